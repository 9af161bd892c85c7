Known issues
============

Each line is a failing test, a missed or unmeasured target, a feature not built yet, or a weakness found by a probe, a review or by reading. A test that fails stays in the suite and is listed in ``dv/known_failing.txt`` with its reason, so that CI reports it as skipped instead of failing.

Features not built
------------------

- No coverage is measured, so the coverage target of CI (90% of lines and branches, and the test plan's cover points) is not run.

Targets missed or not measured
------------------------------

- The 360 MHz clock is not met by the whole block. The first synthesis run (``make synth``, data pins only before placement) showed CFAR -1,218 ps (Doppler power row index into the CFAR row input), Doppler -3,870 ps (write-back counter to the plane buffer read address), cube writer -5,735 ps (range FFT output FIFO pointer to the tile RAM data), detection list -137.5 ps (unbuffered fanout, +1,913 ps after buffering in ``make floorplan``). That run took 1 h 55 min and predates the new CFAR, the banked Doppler plane buffers, the ECC in the front end, the RAM wrapper change and the range FFT output register. A second whole-block run on newer RTL (before the one-port detection list and delay lines) gave 977,837 cells, 719,189 um2 and 336 macros. Its timing report stopped after the first unit when the machine ran out of disk, so it names only the worst path of the block: -29,146 ps in the angle engine, from a FIFO read pointer to the write-mask pins of a transpose macro (one pointer bit drives every mask pin of a packed 1R1W macro, unbuffered before placement), with 3,148 failing endpoints in all and hold -2.0 ps on 736 endpoints. The other units have no whole-block figure on this RTL. Per unit, every unit meets 360 MHz in ``make floorplan``, the Doppler engine only as its five parts (the power unit after buffering). The Doppler engine as one block did not finish, because ABC ran past 60 minutes on its compute part alone.
- Hold at the fast corner is -2.0 ps on 736 endpoints in the synthesis run, flops that drive macro data pins with ideal clocks. Layout hold repair is expected to fix them and has not been run.
- No unit has been laid out to the end of routing. ``make pnr`` was run on the four units under 40,000 cells (detection list, cube writer, memory port, point-cloud writer) on a machine at a load of 40 to 66, and was stopped after about 100 minutes with three units in global routing and the cube writer in global placement. Their last figures, after clock-tree synthesis with estimated wires, were +71 ps, +551 ps and +413 ps of setup slack for the detection list (the earlier 1R1W list), memory port and point-cloud writer. Ingress, control, the range FFT, angle engine, CFAR, repair and the Doppler engine are past 40,000 cells and have no layout build. Control at about 85,000 cells is larger than its function suggests and has not been looked into.
- The default build maps to 268 macros (``make macros``). Whether a floorplan can place them is not known. With the 336 macros of the earlier RTL alone on a 1,200 x 1,200 um core (``make macro_place MACRO_PLACE_NETLIST=macros``), the macro placer ran 58 minutes without a result and was stopped. The flow flattens the netlist, so the placer has no hierarchy to group the macros by. The 64 macros of the earlier detection list alone were placed in 18 minutes.
- CI is over its half-hour aim on two cores. A clean clone ran ``.ci/run`` in 51 minutes on four cores (``taskset -c 2-5``, on a machine also running synthesis and layout), with 9,941 CPU seconds in all, against 14,355 before the testbench and runner changes. Of that, the test step took 7,296 CPU seconds, the mutants 1,724, formal 633, elab 158 and lint 125, so two cores need at least about 83 minutes. A run under ``taskset -c 0,1`` was started on the same tree and had not finished when this was written. What remains is mostly simulation of the design itself at about 30,000 cycles per CPU second (``chirp_timing`` alone is 9.1 million cycles), four top-level model builds of about 270 CPU seconds each, and about 40 unit models of 60 to 130 CPU seconds each.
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
- Of the twelve mutant rows drawn from the new repair, CFAR, control, Doppler and tile buffer code, three survived their tests. Two are waived as equivalent with their reasons in ``dv/mutants/survivors.txt`` (a zero written to a register that is already zero, and a read past the end of a 40-bit base). The third (row 33, the repair lookahead queue's top entry) is proved equivalent in ``make formal`` by a SymbiYosys miter of the original and the mutated module, not by eqy or mcy as the requirements name. An eqy run could not close it, because the proof needs the fact that every queue slot above the count is empty, which eqy gives no place to state, and the merged partition holds the whole queue. The miter assumes that both copies start from the same state in the registers that have no reset.
- The proofs have wall-clock time limits (300 to 1,200 s in their ``.sby`` files), so on a slow or busy machine a proof can run out of time, which fails ``make formal``. The memory-port proof took about 400 s of one core here, and no faster solver was found for it.
- The range FFT stall test reads the shared delay line's step phase by hierarchical name, so renaming those instances breaks the testbench.
- The lint waiver for ``SYNCASYNCNET`` is global, because every ``disable iff`` in the assertion macros triggers it.

Weaknesses found by review or reading
-------------------------------------

- A double error on a plane buffer write-back read is credited to the right frame with no spare cycle, because the next fill can take the buffer in the cycle the error is decoded.
- The repair unit's lookahead queue is about 5,000 flops (33 entries of 152 bits) outside the RAM wrappers. Its channel state save and restore never meet only because ingress sends whole chirps pair by pair, which an assertion checks.
- CFAR holds ``Gr + Tr`` rows ahead even with the range test off, and runs near 7 cycles per cell at ``L = 32`` because of its fixed cost per row.
- Ingress reports frame aborts and ends one cycle later than before, which tightens the port skew limit by a few cycles.
- The tile buffer keeps its own output queue instead of ``sgr_fifo``, because its flush drops every queued beat of an aborted tile in one cycle.
- The detection list's ``in_ready_o`` is high during reset. CFAR shares the reset and offers nothing then. ``in_ready_o`` also depends on ``in_i`` through the entry kind and the kept count, which is the list's worst path in ``make floorplan`` (+962.7 ps).
- A 1R1W array packed several words to a macro row drives every write-mask pin of the macro from one pointer bit. The Doppler power ring fails by 3,373 ps before buffering and passes by 545 ps after it in ``make floorplan``.
- The shared range FFT delay line relies on ``sgr_ram_1p`` holding its read data until the next read, through writes and idle cycles. The wrapper's model does so, and the real macros' behaviour there is not modelled.
- ``ERR_STATUS`` bit 19 covers both chirp-buffer overflow and an early frame start, because ingress gives no reason. ``list_overflow`` is derived from the detection list's 16-bit dropped count, which reads 0 after exactly 65,536 drops.
- The point-cloud writer takes one record every three cycles, against the plan's two, because its free-space count is pipelined.
- The control unit grants frames with region checks that are two cycles old. No APB sequence can expose this, and an assertion watches for it.
