Known issues
============

Each line is a failing test, a missed or unmeasured target, a feature not built yet, or a weakness found by a probe, a review or by reading. A test that fails stays in the suite and is listed in ``dv/known_failing.txt`` with its reason, so that CI reports it as skipped instead of failing.

Features not built
------------------

- The one-port detection list and the one-port range FFT delay lines are proposals in the architecture notes only. Their review found three faults in the detection list proposal (see the design review), which must be fixed before it is built. Until then the detection list takes 64 fakeregfile macros and the delay lines 14.
- No coverage is measured, so the coverage target of CI (90% of lines and branches, and the test plan's cover points) is not run.

Targets missed or not measured
------------------------------

- The 360 MHz clock is not met by the whole block in the one synthesis run made (``make synth``, data pins only before placement): CFAR -1,218 ps (Doppler power row index into the CFAR row input), Doppler -3,870 ps (write-back counter to the plane buffer read address), cube writer -5,735 ps (range FFT output FIFO pointer to the tile RAM data), detection list -137.5 ps (unbuffered fanout, +1,913 ps after buffering in ``make floorplan``). That run took 1 h 55 min and predates the new CFAR, the banked Doppler plane buffers, the ECC in the front end, the RAM wrapper change and the range FFT output register, so it has not been repeated on the current RTL. Per unit, every unit except the Doppler engine meets 360 MHz in ``make floorplan``; the Doppler run did not finish (ABC ran past 40 minutes twice on a loaded machine).
- Hold at the fast corner is -2.0 ps on 736 endpoints in the synthesis run, flops that drive macro data pins with ideal clocks. Layout hold repair is expected to fix them and has not been run.
- ``make pnr`` has not been run. The block is about 915,000 cells, and CFAR, repair, range FFT and angle engine are each past 40,000 cells, so no unit-by-unit layout list is complete yet.
- The default build elaborates to 336 macros (Yosys count, run by hand). No floorplan of the whole block has been tried, so whether it can be placed is not known.
- The release figures in the README were taken by running the release binaries by hand with the plusargs of their ``.f`` files, not through ``make release``. ``make release`` needs about 7 GB for its checker.
- CI is far over its half-hour aim on two cores. The top-level tests alone take about 37 CPU minutes, and the full CI has not been timed with ``taskset -c 0,1``.
- The plane-read useful-beat ratio at ``L = 32`` (``dv/top/chirp_timing.f``) is 83.5% at worst, only 3.5 points above the 80% target. Latency is measured to the header's B response, an upper bound on the last record's write.

Verification gaps
-----------------

- The memory-port proof in ``make formal`` is bounded at depth 20, and within that depth the Doppler client never reaches its 24-tag limit. The detection-list proof runs at ``LIST_DEPTH = 16``. The formal harnesses read a few unit internals by hierarchical name.
- The macro simulation models used by the wrapper tests assume that a read and a write of the same address return the old word. The real macros' behaviour there is not modelled.
- The ECC counters' saturation at ``2^32 - 1`` is not tested. The specification does not say how many times a tile or plane buffer word is read, so the top-level ECC test accepts a corrected count of one or more.
- ``AXI_ERR_INFO`` has a 2-bit client field for five clients. Clients are numbered per direction (the Doppler read is client 0), which the specification does not say, so the error table test checks the client only on writes.
- The specification does not say whether the stream fault flags of an aborted frame reach ``ERR_STATUS``. The error table test accepts either.
- The top-level checker does not model chirps of aborted frames passing the repair unit, so no test aborts a frame with repair on.
- The Doppler unit tests use 2 to 16 planes, below the profile minimum of 128, to keep run time short.
- Tests not written: a change from ``N = 1024`` to ``N = 256`` between frames (too slow, covered with 128 to 256), a commit racing a frame start at the top level (covered in the control unit test), and more than 4,096 detections in the default build in CI (``make release`` runs one such frame, CI uses the ``list64`` build).
- Chirp-buffer overflow aborts depend on timing, and the reference model takes them as an input instead of predicting them.
- Of the twelve mutant rows drawn from the new repair, CFAR, control, Doppler and tile buffer code, three survived their tests. Two are waived as equivalent with their reasons in ``dv/mutants/survivors.txt`` (a zero written to a register that is already zero, and a read past the end of a 40-bit base). The third (row 33, the repair lookahead queue's top entry) has no killing test and no equivalence proof yet, and is listed there as open so that CI does not fail on it.
- The lint waiver for ``SYNCASYNCNET`` is global, because every ``disable iff`` in the assertion macros triggers it.

Weaknesses found by review or reading
-------------------------------------

- The Doppler compute read yields to a result write into the same bank, and the yielded word would be lost because the lanes cannot stall. The group spacing means it cannot happen, and no test has seen it, but the yield and its cover point are still in the RTL.
- A double error on a plane buffer write-back read is credited to the right frame with no spare cycle, because the next fill can take the buffer in the cycle the error is decoded.
- The repair unit's lookahead queue is about 5,000 flops (33 entries of 152 bits) outside the RAM wrappers. Its channel state save and restore never meet only because ingress sends whole chirps pair by pair, which an assertion checks.
- CFAR holds ``Gr + Tr`` rows ahead even with the range test off, and runs near 7 cycles per cell at ``L = 32`` because of its fixed cost per row.
- ``rtl/sgr_ingress.sv`` is about 900 lines, past the 600-line split guideline. Ingress reports frame aborts and ends one cycle later than before, which tightens the port skew limit by a few cycles.
- ``ERR_STATUS`` bit 19 covers both chirp-buffer overflow and an early frame start, because ingress gives no reason. ``list_overflow`` is derived from the detection list's 16-bit dropped count, which reads 0 after exactly 65,536 drops.
- The point-cloud writer takes one record every three cycles, against the plan's two, because its free-space count is pipelined.
- The control unit grants frames with region checks that are two cycles old. No APB sequence can expose this, and an assertion watches for it.
