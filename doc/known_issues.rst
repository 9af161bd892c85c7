Known issues
============

Each line is a failing test, a missed or unmeasured target, a feature not built yet, or a weakness found by a probe or by reading. A test that fails stays in the suite and is listed in ``dv/known_failing.txt`` with its reason, so that CI reports it as skipped instead of failing.

Features not built
------------------

- Interference detection and the raised-cosine taper are not built. The repair unit passes samples unchanged between DC removal and window, and the repair profile fields have no effect. The two rules that a later design must follow (burst length limit, envelope seeded from data) are in the specification.
- TDM-MIMO phase correction is not built. ``tdm_en`` and ``tdm_step`` have no effect. The Doppler engine keeps an empty pipeline stage for it.
- GO and SO CFAR modes, the ordered-statistic range test and the local-peak test are not built. Only CA in Doppler runs, ``cfar_mode`` must be CA and the range and peak enables have no effect.
- SECDED on the chirp, tile and plane memories is not built, and there are no ECC status or injection registers. The memories already use the ECC granule as their word and bank, and the encoder and decoder modules exist with their own test. ``ecc_double`` is never set.
- The frame header does not carry the cube slot of the frame, so the top-level testbench infers the slot from cube write addresses.

Targets not measured
--------------------

- The 15 ms latency from a frame's last chirp to its last record is not measured. The top-level tests run small profiles (``N = 128``, ``L = 32``) without full chirp timing, and the 384-chirp run at full timing does not exist yet.
- The useful-beat ratios (80% during plane reads, 70% during cube writes) are not measured. The memory port counters that give them exist and are checked in the memory-port unit test, but no test reads them over a plane-read or cube-write phase.
- The range-Doppler accuracy figure (``make test``, ``dv/unit/model/model_figures.f``) is measured on the reference model at the full profile. The top-level tests show the RTL bit-true to the model on small profiles only, not at the full profile.
- The 360 MHz clock is missed by CFAR in a pre-placement estimate (``make floorplan``, synthesis and the first floorplan step at the slow corner, ideal clocks, no wires): -1,196 ps from the profile inputs and -706 ps from ``frame_slot_q`` to the read address pins of the 82 row-memory macros, through the wrap-around index arithmetic and one gate that drives all 82 macros. The fix is to register the read address in front of the RAM. Nine other units show positive slack in the same estimate (det_list +2 ps, ingress +11 ps, cube writer +11 ps, the rest above +600 ps); the Doppler engine was not run. The whole block has not been synthesized, ``make pnr`` has not been run, and the default build maps to about 780 fakeregfile macros, which is too many to place.
- The cube writer's tile buffers take 256 fakeram macros and CFAR's 32-bit rows sit in 64-bit regfile macros with half of each unused, because the 1R1W wrapper can only pick fakeregfile.
- ``make synth`` uses one work folder and all cores, so two blocks cannot be synthesized at the same time.
- The CI run takes far longer than the 10-minute aim on 2 cores, because the top-level tests need four separate full builds of the block.

Verification gaps
-----------------

- No coverage is measured yet.
- The memory-port proof in ``make formal`` is bounded at depth 20, and within that depth the Doppler client never reaches its 24-tag limit. Unbounded attempts (k-induction with bitwuzla and yices, abc pdr) did not finish in 15 minutes. The detection-list proof runs at ``LIST_DEPTH = 16``, because at 64 the list RAM maps to macros that have no formal model.
- The formal harnesses read a few unit internals by hierarchical name, so renaming those signals breaks the proofs.
- The mutant table covers the unit files only, not the shared FFT stage and lane.
- The Murphi message model found that a slot could be freed while the Doppler engine had not yet left the frame. The sequencer rule against it is in the design and the control unit test, but no top-level test forces that order.
- The Doppler unit tests use 2 to 16 planes, below the profile minimum of 128, to keep run time short.
- The range FFT has no reset-under-traffic test of its own. The FFT lane has one.
- Chirp-buffer overflow aborts depend on timing, and the reference model takes them as an input instead of predicting them.
- Tests not written: an interference burst across a chirp boundary (repair not built), CFAR windows at the range edges and the smallest range window (range CFAR not built), more than 4,096 detections in the default build (too slow in simulation, covered with the 64-entry build), a change from ``N = 1024`` to ``N = 256`` between frames (too slow, covered with 128 to 256), a commit racing a frame start at the top level (the cycle cannot be seen at the ports, covered in the control unit test).
- The lint waiver for ``SYNCASYNCNET`` is global, because every ``disable iff`` in the assertion macros triggers it. A real synchronous use of an asynchronous reset would not be flagged.

Weaknesses found by reading
---------------------------

- CFAR decides a row only after ``Gr + Tr`` more rows have arrived, although the range test is not built, and the first row of a new frame waits until the previous frame is fully decided.
- The point-cloud writer takes one record every three cycles, against the plan's two, because its free-space count is pipelined.
- The control unit grants frames with region checks that are two cycles old. No APB sequence can expose this, and an assertion watches for it.
- The ingress path from the frame grant through overflow and abort to the chirp-buffer write enable is one long combinational path.
