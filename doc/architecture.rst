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

Plane buffers
~~~~~~~~~~~~~

Every plane buffer is split into six single-port banks, so that no large array needs a second port. A word holds four samples, the four virtual channels ``4g`` to ``4g+3`` of one channel group ``g`` in one loop (or bin), and nine SECDED check bits above them, 137 bits in all. Group ``g`` lives in bank ``g mod 6`` at word ``l * NUM_RX / 2 + g / 6``, which is a plain concatenation because ``NUM_VCH / 4`` is always a multiple of six and ``NUM_RX / 2`` a power of two. A bank holds ``LOOPS_MAX * NUM_RX / 2`` words (2,048 in the default build).

The three buffers still rotate through fill, compute and write-back, and a buffer is in one phase at a time, so each phase has its buffer's six banks to itself:

.. list-table::
   :header-rows: 1

   * - phase
     - accesses per cycle
     - banks
   * - fill
     - one 256-bit beat written (groups ``2j`` and ``2j+1`` of a loop)
     - banks ``2(j mod 3)`` and ``2(j mod 3) + 1``, word ``b / 3`` for beat ``b`` of the plane
   * - compute
     - one word read (group ``g``, loop ``l``) and one result word written (group ``g'``, bin ``d``)
     - banks ``g mod 6`` and ``g' mod 6``
   * - write-back
     - one beat read
     - the same bank pair as the fill of that beat

Fill beats return in any order, so the fill turns the beat index into the bank pair and word with a constant multiply by the reciprocal of three, never a divider. Compute and write-back walk their words in order and keep the bank and word in counters.

Compute reads and writes the same buffer in one cycle. The first result of group ``g`` is written ``L + 37`` cycles after its first read, so the group being written trails the group being read by one to three groups and never sits in the same bank. The read still yields to the write if both name the same bank, because the lanes cannot be stalled. A cover point marks those cycles, and the unit testbench counts them (none so far). When compute moves on to the next plane its reads go to the next buffer while the last results of the previous plane are still written into their own buffer.

Reads take two cycles. The RAM output passes the buffer select into a code register, and the decoders sit behind it (one for the compute word and two for the write-back beat). A single-bit error is corrected on the way out. A double error passes the word on as read, so the frame completes, and sets ``ecc_double`` in the error flags of the frame that owns the buffer. Three encoders sit in front of the banks (two for the fill beat and one for the compute word). Error injection flips bits of the encoder output. An armed injection goes into one word, the compute word ahead of the low word of a fill beat, and then waits for control to disarm it. A continuous injection goes into every word written. The event port reports, per cycle, the number of corrected and of uncorrectable reads and the address of one uncorrectable word as ``{buffer, bank, word}`` (2, 3 and 15 bits).

No RAM is cleared by a reset. A reset in mid-plane returns every buffer to FREE and every counter to its start, and a write that meets the reset edge may or may not land. Compute and write-back only read words that the fill of their own plane has written, so stale words and their check bits are never read after a reset, and no false ECC error can come from them.

The default build uses 18 banks of 2,048 x 137 bits. The RAM wrapper maps each onto four ``fakeram7_2048x39`` macros (156 bits, 19 of them unused), which makes 72 macros for the three buffers. The two-bank 1R1W buffers before this change needed 576 ``fakeregfile`` macros without check bits.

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
     - 3 buffers x 6 banks x ``LOOPS_MAX * NUM_RX / 2`` words of 137 bits, single port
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

The ECC word of every protected memory is its write granule and each granule is its own bank, so no write becomes a read-modify-write. SECDED encoders and decoders exist as shared modules. The plane buffers use them as described above, and the ECC logic of the chirp and tile memories is not built yet (see the known issues).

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
