Shangrao-RSP architecture
=========================

Shangrao-RSP is a single clock domain block. Samples from up to four transceivers are framed into chirps, transformed in range two channels at a time and written to DRAM as a range-major cube. A back end reads the cube one range bin (plane) at a time, transforms it in Doppler in place, sums the power over the virtual channels, runs CFAR on the power rows as they appear, and sends each detection through a 64 x 16 angle transform to a point-cloud record in a DRAM ring. Two cube slots alternate between frames, so the range work of frame n+1 overlaps the Doppler and angle work of frame n.

::

   4x AXI4-S -> ingress -> repair+window -> range FFT -> cube writer --+
      (chirp buffer, 2 halves)               (2 lanes)   (2 tiles)     |
                                                                        v
   APB4 <-> control (registers, tables, sequencer)          memory port <-> AXI4 256b
                                                              ^   ^   ^
   point cloud <- angle engine <- detection list <- CFAR <- Doppler engine
     (ring)       (64 x 16 FFT)     (FIFO RAM)    (rows)   (3 plane buffers)

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - job
     - rate
   * - ingress
     - ``sgr_ingress``
     - port framing and checks, saturation counts, DC sums, chirp buffer
     - one beat per cycle per port
   * - repair and window
     - ``sgr_repair``
     - DC removal, interference repair (place kept, not built), range window
     - two samples per cycle
   * - range FFT
     - ``sgr_range_fft``
     - two single-path delay-feedback radix-2^2 lanes, 128 to ``RANGE_MAX`` points
     - two samples per cycle
   * - cube writer
     - ``sgr_cube_writer``
     - tile buffers in natural bin order, 8-beat bursts, frame completion and abort
     - two samples per cycle in
   * - memory port
     - ``sgr_mem_port``
     - the AXI4 master, write priority, 32 read tags, 4 KiB splitting, counters
     - one R and one W beat per cycle
   * - Doppler engine
     - ``sgr_doppler``
     - plane fill, window, four FFT lanes, in-place write-back, power rows, watermark
     - four samples per cycle
   * - CFAR
     - ``sgr_cfar``
     - row window, CA in Doppler with wrap
     - one cell per 8 cycles or better
   * - detection list
     - ``sgr_det_list``
     - FIFO RAM, first ``LIST_DEPTH`` detections per frame, overflow count
     - one entry per cycle
   * - angle engine
     - ``sgr_angle``
     - snapshot gather, calibration, grid mapping, 64 x 16 FFT, two peaks
     - one detection per 512 cycles
   * - point-cloud writer
     - ``sgr_pcloud``
     - records, headers, ring pointers
     - one record per 3 cycles
   * - control
     - ``sgr_ctrl``
     - APB4 registers, profiles, tables, frame sequencer, interrupts
     -

Shared modules are the package ``sgr_pkg``, the RAM wrappers ``sgr_ram_1p`` and ``sgr_ram_1r1w`` (one-cycle registered read), ``sgr_fifo``, the skid buffer ``sgr_skid``, the SECDED encoder and decoder, the complex multiplier ``sgr_cmul``, the radix-2^2 stage ``sgr_fft_stage`` and lane ``sgr_fft_lane`` that all three transforms use, and ``sgr_rst_sync``. The RAM wrappers carry a behavioural model for simulation and map arrays over 4,096 bits to the ASAP7 fakeram and fakeregfile macros in synthesis.

Units talk through valid and ready. Only ingress cannot be throttled. Every stream carries the frame number and slot of its data, and each unit reads the context of that slot (the profile latched at the frame start and the DRAM bases), so a unit never needs to know which frame another unit is working on.

Front end
---------

Ingress registers every port, checks chirp and frame markers against the profile and writes each port's beats into its own bank of the current chirp-buffer half. A chirp is handed on when every port has closed it. The buffer is then read one channel pair at a time, at one sample index per cycle. With both halves busy, a new chirp start is an overflow and aborts the frame. We keep a valid count per half, so the zero fill of a short chirp comes from logic and never from stale RAM.

Repair and window removes the chirp mean, which ingress summed while the chirp arrived, and multiplies by the range window. The interference detector and taper will sit between these two steps with a lookahead delay.

The range FFT runs two lanes in lockstep. A lane is a chain of radix-2^2 delay-feedback stages with a trailing radix-2 stage for odd powers of two. Stages that the current size does not need are bypassed. The output leaves in bit-reversed order with its natural bin index, and the cube writer writes it straight into the tile buffer at natural order, so no reorder memory is needed.

A tile is ``64 / NUM_RX`` consecutive chirps, which is 256 bytes, one 8-beat burst, per range bin. While one tile fills, the other drains as ``N`` bursts. The frame is complete when its last burst's B response returns, and only then does the slot move to the back end.

Memory port
-----------

All DRAM traffic goes through one AXI4 master. Write clients ask for a burst only when all its beats are buffered, so W never waits on a client inside a burst. The cube writer wins over the Doppler engine, which wins over the point-cloud writer, because ingress cannot be held back. Every outstanding read has its own ID from a pool of 32 tags, and a tag table routes each R beat by its ID to the client and destination offset, so reads may return in any order and interleave. Clients reserve their destination before they ask, so ``RREADY`` stays high. Every request is split at 4 KiB.

Back end
--------

The Doppler engine rotates three plane buffers through fill, compute and write-back. Compute reads row ``l`` for four channels at once, so four FFT lanes run in lockstep without a transpose, and writes each result back in place at row ``d``, which it has already read. The four lanes emit the same bin in the same cycle, so the power accumulator adds four squared magnitudes into one entry, and the same entry comes back only every ``L`` cycles. After the last channel group the row is scaled, saturated, written to the power map and handed to CFAR. The engine publishes a watermark, the count of leading planes whose write-back and power row have all returned their B responses.

CFAR keeps the rows it needs for the range window in a row memory sized for ``2 * (Gr + Tr) + 1`` rows of ``LOOPS_MAX`` words and decides the Doppler test as rows arrive. Detections go into the detection list, which keeps the first ``LIST_DEPTH`` of each frame in order and counts the rest.

The angle engine reads each detection's snapshot only when the watermark of its frame has passed its range bin. The snapshot lands by address in a double-buffered snapshot buffer, and only after its last beat does the engine walk it in ascending channel order, calibrating each channel and writing it to its grid cell, so the highest channel wins a shared cell whatever the return order was. The 64-point azimuth and 16-point elevation transforms use the shared FFT lane. Two peaks are found with quadratic interpolation, using a short iterative divider.

The point-cloud writer reserves a frame's header slot in the ring, writes the records and writes the header last, once the frame is Doppler-complete and the angle engine has finished it. The write pointer moves, and the frame-done interrupt fires, only after the header's B response.

Ownership
---------

The frame sequencer owns the two cube slots. A slot is FREE, FRONT (cube writer) or BACK (Doppler engine, CFAR, angle engine and point-cloud writer). Every hand-over follows a B response, never AXI ordering:

- FRONT to BACK after the last cube write's B response;
- angle reads of plane ``r`` after the watermark passes ``r``;
- BACK to FREE after Doppler-complete, the last snapshot data and the header's B response;
- FRONT to FREE after an aborted frame's last issued cube write has its B response.

Memories
--------

.. list-table::
   :header-rows: 1

   * - memory
     - organisation
     - ECC granule
   * - chirp buffer
     - 2 halves x ``NUM_RX/4`` banks x ``RANGE_MAX`` words of 128 bits, single port
     - 128-bit word
   * - tile buffer
     - 2 tiles x 4 banks of 64-bit words, single port
     - 64-bit word
   * - plane buffer
     - 3 buffers x 2 banks of 128-bit words, ``LOOPS_MAX * NUM_VCH`` samples each, 1R1W
     - 128-bit word
   * - FFT delay lines
     - per lane, up to ``RANGE_MAX / 2`` samples in the first stage
     - none
   * - CFAR row memory
     - ``2 * (Gr + Tr) + 1`` rows of ``LOOPS_MAX`` words
     - none
   * - detection list
     - ``LIST_DEPTH`` entries, 1R1W
     - none
   * - tables
     - range window, Doppler window, calibration, channel map, two banks each, single port
     - none

The ECC word of every protected memory is its write granule and each granule is its own bank, so no write becomes a read-modify-write. SECDED encoders and decoders exist as shared modules, and the ECC logic in the three protected memories is not built yet (see the known issues).

RAM inventory
~~~~~~~~~~~~~

The RAM wrappers keep arrays of up to 4,096 bits in flops and tile larger ones from ASAP7 macros: ``sgr_ram_1p`` from the one-port fakeram macros, which have no write mask, and ``sgr_ram_1r1w`` from the fakeregfile macros, which have one read port, one write port and a bit mask. A 1R1W array whose word fits at least twice in a macro row packs words side by side and writes one of them through the mask. Each array takes the fewest macros among the macro kinds it fills at least half of, and a tie goes to the smallest footprint. The count comes first because the macro count, more than the area, decides whether a floorplan can be placed, and the half-full rule keeps a small array out of a large, mostly empty macro.

The default build (16 receive channels, ``RANGE_MAX = 1024``, ``LIST_DEPTH = 4096``) holds these arrays. Unused bits are macro bits that hold no data, per instance.

.. list-table::
   :header-rows: 1

   * - array
     - instances
     - words x bits
     - ports
     - macro
     - macros
     - unused bits
   * - chirp buffer banks
     - 8
     - 1,024 x 128
     - 1P
     - fakeram_256x128, 1 x 4
     - 32
     - 0
   * - tile buffer banks
     - 8
     - 8,192 x 64
     - 1P
     - fakeram7_2048x39, 2 x 4
     - 64
     - 114,688
   * - range FFT delay lines, stage 1
     - 2
     - 512 x 33
     - 1R1W
     - fakeregfile_128x64, 1 x 4
     - 8
     - 15,872
   * - range FFT delay lines, stage 2
     - 2
     - 256 x 33
     - 1R1W
     - fakeregfile_128x64, 1 x 2
     - 4
     - 7,936
   * - range FFT delay lines, stage 3
     - 2
     - 128 x 33
     - 1R1W
     - fakeregfile_128x64
     - 2
     - 3,968
   * - Doppler FFT delay lines, stage 1
     - 4
     - 128 x 33
     - 1R1W
     - fakeregfile_128x64
     - 4
     - 3,968
   * - Doppler power accumulators
     - 2
     - 256 x 40
     - 1R1W
     - fakeregfile_128x64, 1 x 2
     - 4
     - 6,144
   * - Doppler power beat FIFO
     - 1
     - 32 x 256
     - 1R1W
     - fakeregfile_64x64, 4 x 1
     - 4
     - 8,192
   * - Doppler power row ring
     - 1
     - 512 x 32
     - 1R1W
     - fakeregfile_128x64, 2 words a row, 1 x 2
     - 2
     - 0
   * - Doppler write-back FIFO
     - 1
     - 32 x 256
     - 1R1W
     - fakeregfile_64x64, 4 x 1
     - 4
     - 8,192
   * - plane buffer banks
     - 6
     - 6,144 x 128
     - 1R1W
     - fakeregfile_128x64, 2 x 48
     - 576
     - 0
   * - CFAR row memory
     - 1
     - 10,496 x 32
     - 1R1W
     - fakeregfile_128x64, 2 words a row, 1 x 41
     - 41
     - 0
   * - detection list
     - 1
     - 4,096 x 117
     - 1R1W
     - fakeregfile_128x64, 2 x 32
     - 64
     - 45,056
   * - angle snapshot buffer
     - 1
     - 64 x 256
     - 1R1W
     - fakeregfile_64x64, 4 x 1
     - 4
     - 0
   * - angle grid banks
     - 2
     - 1,024 x 32
     - 1R1W
     - fakeregfile_128x64, 2 words a row, 1 x 4
     - 8
     - 0
   * - angle transpose banks
     - 2
     - 1,024 x 32
     - 1R1W
     - fakeregfile_128x64, 2 words a row, 1 x 4
     - 8
     - 0
   * - range window table banks
     - 2
     - 1,024 x 16
     - 1P
     - fakeram_512x8, 2 x 2
     - 8
     - 0
   * - calibration table banks
     - 2
     - 192 x 32
     - 1P
     - fakeram7_256x32
     - 2
     - 2,048

Macro tiles are given as columns x rows. The Doppler window and channel map tables, the FFT delay lines of 64 words and less, and the descriptor and output FIFOs are at or under 4,096 bits and stay in flops.

The default build maps to 839 macros: 721 fakeregfile_128x64, 12 fakeregfile_64x64, 64 fakeram7_2048x39, 32 fakeram_256x128, 8 fakeram_512x8 and 2 fakeram7_256x32. Yosys (read_slang with ``SYNTHESIS`` defined, flattened) counts the same cells. The plane buffers (576) and the CFAR row memory (41) alone are three quarters of them. We do not expect any floorplan to place 839 macros, and no macro placement of the whole block has been run. For scale, the macro placer took 6 minutes for the 64 macros of the detection list taken alone (``sgr_det_list``, 40% core utilization). The plane buffers and CFAR rows are being re-banked onto one-port macros, and the proposals below would take the detection list and the range FFT from 78 macros to 10.

Proposed one-port organisations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These two changes are proposals only. They need an independent review before they are built.

Detection list. Two entries share one row of a one-port RAM, 2,048 rows of 234 bits, which is exactly six fakeram7_2048x39 macros with no unused bit (64 macros today):

- A write register collects entries in pairs. A complete pair is written as one row, so a row write is needed at most every second cycle.
- A read fetches one row into a two-entry read register, which feeds the output FIFO one entry per cycle, so a row read is also needed at most every second cycle.
- A row write wins over a row read in the same cycle. The read waits one cycle at most, because writes never come in two consecutive cycles, and the list still takes and gives one entry per cycle.
- When the RAM holds no complete row and the write register holds one entry, the reader takes that entry straight from the register and the register empties. A lone entry is never written as a half row, so the capacity stays ``LIST_DEPTH`` entries and order is kept, because every row in the RAM is older than the register.
- The full count is kept in entries. A pair is only written when its row is free, so CFAR is held back at ``LIST_DEPTH`` entries exactly as today.

Range FFT delay lines. The two lanes run in lockstep, so in each stage both lanes' delay lines see the same address in every step. One one-port RAM per stage holds both lanes and two consecutive steps in a row (132 bits, half as many rows as the line has words):

- The pointer's low bit splits the steps into even and odd. A row is read on an even step, two steps before its first word is due, and lands in a two-row read register. A row is written on the odd step after its second word was made. So the port serves at most one access per step, and a stalled lane (``en_i`` low) issues none.
- A word written at step ``t`` is next read for step ``t + D`` with ``D`` the line length, and the row is written by step ``t + 3`` and read again from step ``t + D - 2``. Every line that uses a RAM has ``D`` of 128 or more, and the half-span mode only halves ``D``.
- Macros: one fakeram7_256x256 for the 512-word lines, two fakeram7_64x256 for the 256-word lines and one fakeram7_64x256 for the 128-word lines, 4 macros against 14 today.
- ``sgr_fft_stage`` is shared by the Doppler and angle lanes. They keep the per-lane 1R1W line, chosen by a parameter, because their longest line has 128 words.

We keep the angle engine's buffers on 1R1W macros. Each is 32 Kbit or less and packed without unused bits, and splitting the grid and transpose banks into one-port RAMs per buffer would give the same number of macros (and save two on the snapshot buffer).

Budgets
-------

At the full profile (``N = 512``, ``L = 128``, 192 virtual channels, 20 us chirps at 360 MHz):

.. list-table::
   :header-rows: 1

   * - item
     - figure
   * - range FFT per chirp
     - 16 x 512 / 2 = 4,096 cycles of 7,200
   * - cube write per chirp
     - 32 KiB = 1,024 beats, 14% of the W channel
   * - plane
     - 128 x 192 x 4 bytes = 96 KiB = 3,072 beats
   * - Doppler compute per plane
     - 6,144 cycles; fill and write-back each need half of their channel
   * - Doppler for a frame
     - 512 x 6,144 cycles = 8.7 ms
   * - CFAR
     - 128 cells per row at 8 cycles, 1,024 of 6,144 cycles
   * - angle
     - 512 cycles per detection, 4,096 detections in 5.8 ms
   * - last record after last chirp
     - about 9 ms plus angle backlog, 15 ms required

These are the plan's figures. Measured figures are in the README with the make target that measured them.

Ordering models
---------------

Before the memory port and sequencer RTL were written, the DRAM ordering protocol was model-checked in Murphi (``make model``, outside CI). Both models pass.

- The message model has two cube slots, two planes, the five memory clients and a memory that reorders reads and returns B responses out of order across IDs. It checks ownership, data (a read returns the latest completed write), order and deadlock. It leaves out more than one location per plane, more than one detection per plane, Doppler reads with more than one tag, the CFAR delay, profiles, table banks, ring wrap and ring full, error responses, reset and the power-map contents (only their B responses are modelled), and it cuts frame numbers to one generation bit per slot.
- The port pipeline model steps the memory port one clock at a time with its tag table, reservations, write slots, per-ID order, W commands and B queue. It uses three tags (client limits 2 and 1), two write clients, two write slots and 2-beat requests, and leaves out data, counters and ``idle_o``. Reads and writes never run together in it, so the error-log priority and a full B queue are left to the memory-port unit test.

The models found four cases. Write-back of frame n+1 stacked behind frame n overflowed a write queue, so the 16-write limit became part of the port. A slot could be freed while the Doppler engine had not yet left its frame, so BACK to FREE waits for the engine to have taken the frame and reached Doppler-complete. A slave that holds ``AWREADY`` until it sees W data deadlocked a port that waited for ``AWREADY``, so W follows ``AWVALID`` without waiting. A request that crosses 4 KiB from a client with one tag was never granted, so every read client may hold at least two tags. Each has a memory-port unit test or a frame-sequencer proof.
