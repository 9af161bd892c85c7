Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and saw only the requirements and the plan. They worked concrete cases through it and reported the faults they could show. A second review of the plan against the requirements added six cases. Each row gives the failing case, its severity, the fix now in the design or specification, and the test or run that covers it. Where that test does not exist yet, the row says so, and the known-issues list carries it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - test or run
   * - An aborted frame (early frame start after chirp 200 of 384, or chirp-buffer overflow) had no way out of FRONT, so its slot and table banks stayed owned until reset.
     - high
     - Abort path: the cube writer discards the frame and the slot goes FRONT to FREE once the frame's issued cube writes have returned. The profile and slot checks come before a slot is taken.
     - Top-level test of a truncated frame followed by three good frames (``dv/top/abort_then_good.f``); abort in the control and cube writer unit tests; the frame-sequencer proof of ``make formal`` includes FRONT to FREE on abort done.
   * - Port skew of up to one chirp overran a shared chirp buffer: port 3 leading port 0 by 6,500 cycles overwrote samples 0 to 36 of channels 14 and 15 before they were read.
     - high
     - One bank per port in each half, a half released when its read ends, a chirp start into an unreleased half is an overflow. Skew limit ``2T - A - F`` stated in the specification.
     - Ingress unit tests and top-level tests with skew just inside and just outside the limit (``dv/top/skew_inside.f``, ``dv/top/skew_outside.f``); a profile change from ``N = 128`` to ``N = 256`` with frame 0 still in the back end (``dv/top/profile_change.f``). A change from ``N = 1024`` to ``N = 256`` with the last port lagging inside the limit and frame 1 granted while frame 0's last chirp is read (``dv/top/size_change_1024.f``).
   * - Bursts crossed 4 KiB (a snapshot at ``NUM_RX = 8`` over 0x1F80 to 0x20FF, a 24-beat row as 16 + 8, ring records).
     - high
     - The memory port splits every request at 4 KiB, each read piece with its own tag, and asserts that no AR or AW burst crosses 4 KiB. The memory model fails any crossing burst.
     - Assertion in the memory port and protocol check in the AXI memory model, active in every test that uses them; the memory-port unit tests drive requests across 4 KiB; top-level tests at ``NUM_RX = 4`` and 8 (``dv/top/e2e_rx4.f``, ``dv/top/e2e_rx8.f``); bounded proof of no 4 KiB crossing in ``make formal``.
   * - A chirp that lost its TLAST absorbed the next chirp's first beats, so the port fell one chirp behind and the frame was lost.
     - high
     - A chirp closes at its ``N``-th beat. A chirp start on a port with an open chirp closes it as short. Beats after a closed chirp are dropped and counted.
     - Ingress unit test with TLAST lost mid-frame; top-level stream fault test (``dv/top/stream_faults.f``).
   * - Angle scatter depended on R beat order: with channels 40 and 130 on one grid cell and tag 7 returning before tag 5, channel 40 won.
     - high
     - Double-buffered snapshot buffer as the read destination, and the scatter walks channels in ascending order after the last beat.
     - Angle unit test with duplicate grid positions and reordered returns; top-level test with duplicate map entries and a memory model that reorders and interleaves (``dv/top/duplicate_map.f``).
   * - Whole-word SECDED turned the FFT's 64-bit tile writes and the Doppler's 128-bit writes into read-modify-writes, halving both rates.
     - high
     - The ECC word equals the write granule and each granule is its own bank (128-bit chirp words, 64-bit tile words, 128-bit plane words).
     - Full-rate checks with the final memory organisation: a 16 x 512 chirp in 4,096 cycles (``dv/unit/range_fft/range_fft_full_rate.f``) and a 128 x 192 plane in 6,144.3 cycles with ECC on (``dv/unit/doppler/doppler_rate.f``); ECC injection tests of each memory (``dv/unit/ingress/ingress_ecc.f``, ``dv/unit/cube_writer/cube_writer_ecc.f``, ``dv/unit/doppler/doppler_planes_ecc.f``, ``dv/top/ecc_injection.f``).
   * - Header, slot release and frame-done did not wait for the Doppler engine's last writes, so with ``Gr = 1, Tr = 2`` the header's B could return before plane 511's write-back B.
     - medium
     - Doppler-complete (watermark count ``N``, including power rows) gates the header, frame-done and BACK to FREE.
     - Top-level test with delayed B responses on the Doppler ID and slot reuse (``dv/top/slow_doppler_b.f``), with a five-cell Doppler window and no range test; release conditions in the control unit test and the frame-sequencer proof.
   * - The shadow profile could latch half an update (``L = 256`` with a 128-entry window).
     - medium
     - Staging set and commit bit; a frame request latches only the committed set as it stood in the cycle of the first frame-start beat, two cycles before the request reaches the sequencer, so a commit in the beat's cycle or later gives the old set.
     - Control unit test of a commit from two cycles before the beat to one cycle after the request, with the profile check; the beat, the cycle after it and the cycle before it at the top level, with the offset checked at the ports (``dv/top/commit_before_request.f``, ``dv/top/commit_with_request.f``, ``dv/top/commit_after_request.f``).
   * - A ring smaller than one worst-case frame deadlocked for good.
     - medium
     - A ring smaller than a header plus ``2 * LIST_DEPTH`` records is refused by the region check.
     - Region check in the control unit test; point-cloud unit test at the minimum ring size with late software (``dv/unit/pcloud/pcloud_ring.f``); top-level test with more detections than ``LIST_DEPTH`` and a full ring drained late (``dv/top/ring_overflow_list64.f``).
   * - The envelope loop held a 16 x 16 multiply and a compare in one cycle, about 2.75 ns against 2.78 ns.
     - medium
     - The threshold multiply moves a stage ahead of the compare.
     - Per-unit timing estimate of the repair unit, +712 ps at the slow corner (``make floorplan UNITS=sgr_repair``).
   * - Clearing the 1,024-cell angle grid through one write port cost 1,024 cycles per detection.
     - medium
     - Per-cell valid bits cleared in one cycle.
     - Angle unit test measuring 512.0 cycles per detection back to back (``dv/unit/angle/angle_rate.f``).

The worst case of 4,096 detections all in the far half of range was not changed. It ends about 14.4 ms after the last chirp, inside the 15 ms target with little margin, and needs a full-frame run, which is not done.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - test or run
   * - A frozen interference envelope locks up when a strong target appears (envelope 200, threshold 4x, tone at 2,000), so every later chirp of that channel is zeroed. An envelope that starts at zero after reset locks up on the first sample.
     - high
     - A burst ends after ``repair_max_burst`` samples and the envelope then tracks again; the envelope is seeded from the first chirp after reset. Both rules are in the specification.
     - Repair unit test with a strong target at ten times the settled envelope, bursts longer than ``repair_max_burst`` and repair off then on (``dv/unit/repair/repair_model.f``); top-level interference test (``dv/top/interference_repair.f``).
   * - A profile change can place the new frame's cube over the cube still in the angle engine (N = 512 slot 1 at 48 MiB against N = 1024 slot 0 over 0 to 96 MiB).
     - high
     - DRAM bases moved out of the profile into region registers writable only while idle. A frame is refused when its cube or power map exceeds its region or any two regions overlap.
     - Control unit test of the region checks and of the idle-only write rule; top-level profile change with refused writes to a locked bank and to a region register (``dv/top/profile_change.f``).
   * - Reset in mid-traffic leaves the AXI slave with half a write burst and stale responses that the block takes as new.
     - high
     - ``CTRL.ENABLE`` is the halt control, ``STATUS.IDLE`` reports a drained block, and the specification allows ``rst_ni`` alone only when idle, otherwise the AXI slave path must be reset with the block.
     - Top-level reset of block and memory together in mid-traffic (``dv/top/e2e_reset_all.f``) and of the block alone after ``IDLE`` with the memory kept running (``dv/top/e2e_reset_block.f``).
   * - After an early frame marker, the aborted frame's last chirp still in the repair unit and FFT reaches the cube writer and is taken as the new frame's first chirp.
     - high
     - Each chirp carries its frame number to the cube writer, which takes a sample only for the frame that holds its slot and is not aborted. The slot is freed only after the frame's writes have returned.
     - Cube writer unit tests of an abort with chirps of the aborted frame still arriving, and of late chirps of two aborted frames of one slot after the slot is granted to a third (``cube_writer_abort_reuse``); top-level abort followed by good frames (``dv/top/abort_then_good.f``).
   * - A lost TLAST on the last chirp of a frame costs the whole frame, because the chirp stays open until the next frame's marker.
     - high
     - A chirp closes at its ``N``-th beat, and an open short chirp closes after ``chirp_timeout`` cycles without beats.
     - Ingress unit test with TLAST lost on the last chirp of a frame, closed by the timeout and by the next frame start; top-level stream fault test (``dv/top/stream_faults.f``).
   * - An exactly full ring looks empty, so software skips eight unread frames.
     - high
     - Both ring pointers carry a wrap bit, and full and empty are defined from it in the specification.
     - Point-cloud unit test at the minimum ring size, with frames as large as the whole ring and several unread frames (``dv/unit/pcloud/pcloud_ring.f``).

CFAR row memory and selection
-----------------------------

The CFAR row memory, selection lanes and row unit were reviewed in the same way, by a reviewer who saw only the requirements and the architecture notes, while their RTL was being written.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - test or run
   * - The lanes finish a word in 11 cycles and the row unit in 12, so by the end of a row of 256 cells the lanes are about 28 values ahead, and a column read reloads a lane whose ``X`` the join has not taken. Under backpressure the row unit also emits the cells of reads still in flight with nowhere to hold them.
     - high
     - The lanes write each pair of ``X`` values into a FIFO, and a column read is issued only while the FIFO has room for every pair in the lanes or in flight. The row unit issues a read that emits a cell only while its cell FIFO has room for every emit in flight.
     - CFAR unit tests with random stalls on both sides and every test enabled (``dv/unit/cfar/cfar_modes.f``, ``dv/unit/cfar/cfar_modes_list64.f``), FIFO room assertions in ``sgr_cfar_lanes``, ``sgr_cfar_local`` and ``sgr_cfar``.
   * - A Doppler window wider than the row (``2 * (Gd + Td) + 1 > L``) would count a cell twice.
     - low
     - None needed, because the profile check refuses such a frame.
     - Profile check of the control unit (``sgr_ctrl_check``). No CFAR test drives such a profile.
   * - A rank outside ``1`` to ``2 * Tr``, or outside the cells of the one side used near a range edge, has no ``k``-th value.
     - low
     - None needed, because the profile check bounds ``cfar_os_k`` and a side is used only when all its rows are in the frame, which makes ``(cfar_os_k + 1) >> 1`` at most ``Tr``.
     - CFAR unit tests at ``k = 1``, ``k = 2 * Tr`` and the range edges (``dv/unit/cfar/cfar_modes.f``).
   * - A plateau of two saturated cells could pass the local-peak test twice or not at all.
     - low
     - None needed, because the specification's tie rule (greater than every earlier neighbour, not less than every later one) passes exactly the earlier cell.
     - CFAR unit tests with plateaus (``dv/unit/cfar/cfar_modes.f``).

Plane buffers
-------------

The plane buffers in six single-port banks were reviewed in the same way after their RTL had been written.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - test or run
   * - With ``L = 256`` in frame n and ``L = 32`` in frame n+1, compute would start the first plane of frame n+1 with the lanes set to 32 points while the bypassed first stage still holds the second half of frame n's last group.
     - high
     - None needed. The first plane of a frame is started only once compute is idle, so the lanes have drained. The review had only the architecture notes, which did not say so.
     - Doppler unit test with ``L`` going from 256 to 32 and back between frames (``dv/unit/doppler/doppler_l256.f``), cover point ``frame_change_waits``.
   * - A compute read that yields to a result write in the same bank would lose its word, because the lanes cannot stall. The group distance (two or three groups at ``L = 32``, one or two above) means it can never happen.
     - low
     - The yield is removed, because the case cannot occur. Reads no longer wait on writes, and assertions in compute and in the plane buffer fail if a read and a write of one buffer name the same bank.
     - Doppler unit tests, with assertions on.
   * - The first result is written ``L + 37`` cycles after the first read, which the notes set against a lane latency of ``L + 40``.
     - low
     - The figure is the measured one. The notes were not changed.
     - Doppler unit tests (``dv/unit/doppler/doppler_rate.f``).
   * - The uncorrectable-error address had a 15-bit word field where 11 bits are used, and the choice among several uncorrectable reads in one cycle was not stated.
     - low
     - The width is kept. The specification now states the order (compute word, then the low and high half of a write-back beat), which is the order the RTL had.
     - Plane buffer unit test with random double errors (``dv/unit/doppler/doppler_planes_ecc.f``).
   * - The reciprocal of three for the fill address was not given, and a short constant fails at beat 2,048.
     - low
     - The constant (43,691 with a 17-bit shift) is in the notes, and an assertion checks every quotient.
     - Assertion ``third_exact`` in every Doppler test.

One-port detection list and range FFT delay lines
-------------------------------------------------

Two proposals to take the detection list and the range FFT delay lines onto one-port macros were reviewed in the same way. The detection list proposal was then rewritten with the fixes in the first three rows and reviewed again by a second reviewer, who worked cases through a cycle model of the paragraph with an exhaustive search of every valid and ready sequence for ``LIST_DEPTH`` of 2 to 32 and found the four low faults in the last rows. Both organisations are built.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - test or run
   * - A lone entry in the write register taken straight to the reader while a row read is in flight leaves the list out of order (e1 and e2 in row 0 under read, e3 passes them).
     - high
     - The shortcut is allowed only with no row in the RAM, no row landing and room in the read register, and the entry joins the read register behind the entries already there.
     - ``dv/unit/det_list/det_list.f`` and ``det_list_depth64.f`` (queue model, shortcut behind held entries), and the ``det_list`` proof.
   * - The shortcut and a pair write in the same cycle put the same entry out twice.
     - high
     - The shortcut takes the lone entry first and the arriving entry becomes the new lone entry, with no row written in that cycle.
     - The same unit tests (shortcut with an entry arriving) and the ``det_list`` proof.
   * - A two-entry read register cannot give one entry per cycle without losing a row when the consumer stalls in the landing cycle.
     - medium
     - A five-entry read register, and a row read only when the whole row fits even if the consumer takes nothing before it lands. Five entries, not three, keep one entry per cycle when a pair write delays a read by a cycle.
     - The same unit tests (stalls in the landing cycle, full rate with rows in the RAM) and the ``det_list`` proof.
   * - The delay-line note gave 128 words as the shortest RAM-backed line, but the half-span mode runs the 128-word line at 64.
     - low
     - The note gives 64 words. The scheme needs a line of six or more, which the shared line asserts for its length in both modes.
     - Assertions ``depth_legal`` and ``length_legal`` of ``sgr_fft_line`` in every range FFT test. N = 128 runs the 128-word line at 64 in ``range_fft_stall_phase`` and ``range_fft_stall_reset``.
   * - The notes said an odd count leaves the last entry lone. With the consumer stopped, START, eight detections and END (an even count) leave END lone, because parity counts from the last shortcut.
     - low
     - The notes now say that it depends on the arrivals since the last shortcut, and that the shortcut also needs a free read-register entry.
     - ``dv/unit/det_list/det_list.f`` (odd and even frames, then 2,000 idle cycles, END must come out).
   * - The notes did not say that a row read lands in the next cycle. With registered RAM inputs a read would land two cycles later, and with the consumer stopped and three rows in the RAM three reads would put six entries into a five-entry register.
     - low
     - The notes state that the RAM's inputs come from this cycle's decision, and that a register stage would need the room rule to count every row in flight.
     - Assertion on the landing row's room in every detection list test, and the ``det_list`` proof.
   * - ``LIST_DEPTH`` must be even, and the pointer wrap for a row count that is not a power of two was not stated.
     - low
     - ``LIST_DEPTH`` must be a power of two of at least 4, asserted at elaboration.
     - Assertion ``depth_power_of_two`` in every detection list test (4,096 and 64).
   * - ``in_ready_o`` is high during reset.
     - low
     - ``in_ready_o`` is now a register, low in reset and in the first cycle after it (see the next section).
     - Assertions ``ready_low_in_reset`` and ``ready_follows_hold_rule`` in every detection list test, and the ``det_list`` proof.

Registered detection-list ready
-------------------------------

The list's input ready was made a register, low in reset, and a detection past ``LIST_DEPTH`` is now held like any other while the list is full. The END token's overflow flag is rebuilt from the saturating dropped count instead of being stored. A reviewer who saw only the requirements and the architecture notes worked the change through a cycle model of the notes at ``LIST_DEPTH`` 4, 8 and 16 (random frames of up to ``2 * LIST_DEPTH + 3`` detections with the consumer stopped in windows, 65,535 and 65,536 drops, resets in mid-traffic, next-frame input while older entries are held) and found no loss, duplicate, reordering or deadlock, and the ``LIST_DEPTH + 6`` bound exact. Two low findings remain.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - test or run
   * - The notes' reset list left out the kept and dropped counts, so after a reset with 5,000 detections of a frame counted, correct output would depend on the first beat after reset being a START.
     - low
     - The RTL already resets both counts. The notes now list them.
     - No test can tell, because every frame starts with a START, which clears both counts. The reset of both counts was read in the RTL.
   * - The path from ``in_valid_i`` through the kind decode and the kept-count compare still reaches the RAM's enable, write enable and address select with no register between.
     - low
     - Not changed. The path meets 360 MHz before placement.
     - ``make floorplan UNITS=sgr_det_list``: worst slack +1,271.0 ps, from ``in_i`` to the list RAM pins.


Findings of a code read
-----------------------

A read of the RTL and the known-issues list against the requirements found the faults below. They are fixed in the RTL and the specification.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - test or run
   * - ``ERR_STATUS`` bit 19 was set by both an early frame start and a chirp-buffer overflow, so software could not tell why a frame was aborted.
     - medium
     - Ingress reports the reason with the abort. Bit 19 is an early frame start and bit 21 a chirp-buffer overflow, each with its enable bit.
     - ``dv/unit/ingress/ingress_framing.f``, ``ingress_skew.f``, ``ingress_both_reasons.f`` (both reasons in one cycle), ``dv/unit/ctrl/ctrl_errors.f``; top level ``abort_then_good``, ``skew_outside`` and ``error_table_list64`` check the exact bits.
   * - A frame aborted after a short chirp, stray beats or a wrong slot reported nothing of those faults, because the frame never got a header.
     - medium
     - Ingress keeps each slot's stream flags from its grant and reports them with the abort. Control sets them in ``ERR_STATUS`` in the cycle of the reason bit.
     - ``dv/unit/ingress/ingress_framing.f``, ``dv/unit/ctrl/ctrl_errors.f``; ``error_table_list64`` expects exactly bits 0, 1, 2, 10 and 19 for its early-start abort.
   * - ``AXI_ERR_INFO`` had a 2-bit client field for five clients, numbered per direction.
     - low
     - ``CLIENT`` in [4:2] numbers the five clients block-wide and ``WRITE`` moved to bit 5.
     - ``dv/unit/mem_port/mem_port_errors.f``, ``dv/unit/ctrl/ctrl_regs.f``; ``error_table_list64`` compares the whole word for a snapshot read, plane reads and Doppler writes.
   * - The list overflow flag of a frame was derived from its dropped count, and ``in_ready_o`` of the list depended on ``in_i`` (the unit's worst path).
     - low
     - The END token carries an overflow flag, and ``in_ready_o`` is a register (see the registered detection-list ready above).
     - ``dv/unit/det_list/det_list_depth64.f`` (65,536 and 70,000 drops), ``dv/unit/pcloud/pcloud_ring.f``, ``dv/top/list_overflow_4096.f``.
   * - A 1R1W array that packs several words to a macro row decoded its write mask from the user's address, so one pointer bit drove every mask pin of the macro (-29,146 ps in the whole-block synthesis, -3,373 ps in the Doppler power ring).
     - high
     - The packed array registers its write for one cycle, with one mask register per eight mask pins of each macro, and forwards a read of the word in the write stage.
     - ``dv/unit/common/ram_macros_pack.f``, ``ram_macros_quad.f``, ``ram_macros_odd.f``; ``make floorplan``: Doppler power +649.7 ps, angle engine +603.4 ps.
   * - The high word of each 40-bit base register was read with a select that a one-bit change could push past the register, which a simulator returns as zero.
     - low
     - The high word of each base is its own 8-bit field.
     - ``dv/unit/ctrl/ctrl_regs.f``.

Packed 1R1W write stage and control table macros
------------------------------------------------

The packed write stage and the move of the control tables' larger banks onto one-port macros were reviewed by a reviewer who saw only the requirements and the architecture notes. Two of the findings were already handled in the specification or the RTL, and the notes did not say so.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - test or run
   * - An APB write to a table bank that a frame still reads (the profile change corner, with both banks claimed by frames in flight) meets the frame's read on a one-port macro.
     - high as reported, no fault in the design
     - The specification already refuses an access to a bank that a FRONT or BACK slot selects with ``PSLVERR``, and the table gives a busy bank's port to the unit alone. The notes did not say so.
     - Assertion ``apb_never_on_busy_bank`` in every test with control, and the table tests of ``dv/unit/ctrl`` (``ctrl_tables.f``).
   * - The notes did not say which register supplies a forwarded word. Read literally, a write in the read cycle could replace it (W(a) in c1, then R(a) with W(b) in c2), or the hold could lose it after an idle cycle.
     - medium as reported, no fault in the design
     - The RTL copies the stage's data into a forward register in the read cycle and the hold register takes the copy. The notes now say so.
     - ``dv/unit/common/ram_macros_pack.f`` (1,891 same-cycle collisions and 1,878 next-cycle reads of the written word), ``ram_macros_quad.f``.
   * - One mask register per eight pins is wrong for a word width that is not a multiple of eight, where one group would span two words.
     - low
     - The groups are counted per word slot, with a short last group. The notes now say so.
     - ``dv/unit/common/ram_macros_odd.f`` (20-bit words with a partial group).
   * - The write stage's enable has no reset, and a write issued in the cycle before a reset lands in the first reset cycle.
     - low
     - Not changed, because the wrappers have no reset and readers only trust words written since reset. Listed in the known issues.
     - None.
   * - The inventory's fill rule, its unused-bit column and the macro count sentence disagreed with the table (the channel map fills 37.5% of its macros, 336 - 58 - 10 is 268, not 272).
     - low
     - The notes say that table banks go to macros whatever the fill, that unused bits are summed over a row's instances, and where the four extra macros come from.
     - ``make macros`` counts 272.

Range size change between frames
--------------------------------

The top-level test ``size_change_1024`` found that a frame of ``N = 256`` after one of ``N = 1024`` is aborted by a chirp-buffer overflow while its ports stay inside the skew limit. The range FFT takes a new size only once its lanes are empty, so the first chirp of the new size is read about ``N_old + 34`` cycles late (1,058 cycles at ``N_old = 1024``) and its half is released that much later. A first rule proposed for the specification bounded the new frame's chirps 1 and 2 after the old frame's last chirp. A reviewer who saw only the requirements and the proposed text showed that it still let a conforming stream overflow, so it was not taken. The first table keeps those findings with what answers each now.

We then decided the matter in the specification and not in the FFT. A stream must keep ``T >= F`` and the skew limit across frame boundaries, a chirp start that finds its half unreleased aborts the frame that the chirp belongs to, and a change of ``N`` needs an idle gap of ``G = 2 * F_old + N_old + 64`` cycles after the previous frame's last chirp has closed on every port. ``size_change_1024`` keeps its stimulus, which breaks the gap, and now checks the outcome that the specification gives it.

.. list-table:: Findings on the first proposed rule
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - test or run
   * - A short last chirp in the old frame (``NUM_RX = 16``, 512 to 256, every port closing chirp ``g`` on beat 31) moves the completion point earlier but not the read of that chirp, so a new chirp 1 placed by the rule lands 1,210 cycles before its half is released.
     - medium
     - The gap ``G`` counts from the close of the last chirp and covers two full reads of the old size whatever the chirps' length.
     - ``dv/top/size_change_gap.f`` at exactly ``G`` with full chirps. A short last chirp at a size change has no test.
   * - Nothing bounds the new frame's chirp 0. A port that has finished the old frame may start the next one while a lagging port still fills the old frame's last chirp, and the new chirp 0 overflows the half of the old chirp ``g - 1`` (``NUM_RX = 16``, 128 to 1024, port 3 lagging 1,500 cycles). The specification did not say which of the two open frames an overflow aborts.
     - medium
     - The skew limit holds across frame boundaries, and an overflow aborts the frame that the overflowing chirp belongs to, so the old frame completes.
     - ``dv/top/overflow_next_frame.f``: the new frame's chirp 0 overflows with the last port past the limit at the boundary, the new frame is aborted and the old one completes bit-true.
   * - After two size changes in a row at one beat per cycle the backlog of the first change never drains, and the second change's chirp 1 lands 2,048 cycles early.
     - low
     - The gap lets the lanes drain before the new frame starts, so no backlog carries into the next frame.
     - ``dv/top/size_change_gap.f`` (1024 to 256 to 1024 at exactly ``G``).
   * - Chirp 3 and later can overflow where ``T < F``, which the skew limit does not exclude (``NUM_RX = 16``, one beat per cycle, 128 to 512, ``T1 = 2,400``).
     - low
     - The specification states ``T >= F``.
     - ``dv/top/size_change_gap.f`` runs every frame at ``T = F`` but the one stretched for its slot.
   * - The architecture notes said that the read waits while fill samples push the old transform out, and the proposed rule assumed that the fill starts when the old frame's last read ends. The two readings differ by up to 960 cycles at 1024 to 128.
     - medium
     - The notes now say that a lane feeds fill samples on its own between transforms, so the drain starts at the old size's last read whether or not a new chirp waits.
     - ``dv/top/size_change_gap.f`` (1024 to 256 and 1024 to 512 at exactly ``G``).
   * - The first ``N_old = 1024`` was the only size measured. ``N_old + 64`` for smaller sizes rested on reading the RTL.
     - low
     - ``G`` is tested from every size of the default build.
     - ``dv/top/size_change_gap.f`` (from 128, 256 and 1024), ``dv/top/size_change_gap_rx4.f`` (from 1024 at ``NUM_RX = 4``).

A second reviewer, who saw only the requirements and the specification with the gap rule, worked a short last chirp, a lagging port at the skew limit within a frame and across a boundary, two changes in a row, ``T = F``, ``N`` of 128 and 1024 in both directions, ``NUM_RX`` of 4 and 16, an overflow of the next frame's chirp 0 at an unchanged ``N``, and a frame start inside the gap. Every figure of the draft was recomputed and found right. The cases below are the faults shown. The top-level tests of the gap then found two more, in the last two rows.

.. list-table:: Findings on the gap rule
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - test or run
   * - The draft counted the gap and ``A`` from a chirp's last beat, but a chirp without ``tlast`` closes only at the chirp timeout or at the port's next chirp start. From 1024 to 512 with every port sending 600 beats of the last chirp and no ``tlast``, the new frame's chirp 1 meets the old chirp's half while it is still read, and the new frame is aborted although it kept the gap.
     - high
     - ``G`` and ``A`` count from a chirp's close. A chirp that closes late moves the start of the gap.
     - None at the top level. The ingress unit tests cover the closing of a chirp by timeout and by the next chirp start.
   * - The draft did not say what a lagging port does at its frame start for a new frame that was aborted by overflow before the port entered it. Read literally, it would ask for a new frame, and a frame the block treats as granted would hold chirp-buffer banks with partial chirps and abort the next good frame.
     - medium
     - Such a port discards its beats until its next frame start, as for a refused frame. In the RTL, a frame that is aborted is no longer granted to a port that joins it later, also in the cycle of the abort. The specification also says which port's chirp numbering a new frame continues.
     - ``dv/top/overflow_next_frame.f``: the lagging port joins the aborted frame, and the next frame after a clean gap is bit-true.
   * - The outcome of a stream exactly at the skew limit depended on pipeline latencies that the draft did not state.
     - medium
     - The specification gives the exact rule, that every chirp starts at least 16 cycles after the read of the chirp two before it has ended, and the skew limit becomes ``2T - A - F - 16``. A stream that starts a chirp before that read has ended always overflows.
     - ``dv/top/size_change_gap.f`` and ``dv/top/size_change_gap_rx4.f`` run every frame at the skew limit.
   * - ``2T`` is ambiguous at a frame boundary, where the period changes. A port that starts the next frame's chirps 17,200 and then 7,200 cycles apart allows a lag of 29,792 by the period of the first, while the new frame overflows at a lag of 20,000.
     - low
     - The exact rule is stated with the actual chirp starts, and the period limits only for a fixed period.
     - ``dv/top/overflow_next_frame.f`` crosses the boundary past the limit.
   * - It was not clear which frame counts as the previous one for ``G`` when a refused frame comes between.
     - low
     - ``G`` counts from the last granted frame, because a refused frame writes no chirp.
     - None.
   * - At ``T = F`` the read fell one cycle further behind with every chirp, because a new read started only the cycle after the last read of the chirp before, and a frame at the skew limit overflowed at chirp 2.
     - high
     - The next read may start in the cycle of the last read of the chirp before, so reads keep pace at ``T = F``.
     - ``dv/top/size_change_gap.f`` (every frame at ``T = F`` but one).
   * - At exactly ``2T - A - F`` a frame overflowed at chirp 2, one cycle too wide.
     - medium
     - The skew limit keeps 16 cycles for the pipeline.
     - ``dv/top/size_change_gap.f`` at the limit, ``dv/top/skew_outside.f`` 96 cycles past ``2T - A - F``.

The reviewer also noted that a frame that starts inside the gap without meeting an unreleased half completes with no report, and that the rule assumes the memory port keeps up with cube writes. The specification says both.

Cube compression
----------------

A reviewer who saw only the requirements and the architecture with its new section on cube compression worked the section through compressed and raw frames in the two slots, an abort in the middle of a block, ECC errors in the staging memory, a corrupt exponent, and every build and size. The layout, tile and burst sizes, the staging bank use, the plane-buffer banks of a decoded beat and the fill and write-back rates were recomputed and found right. The faults shown are below.

.. list-table:: Findings on cube compression
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - test or run
   * - The codec adds latency to the compressed path only. A compressed frame followed by a raw one puts the last encoded blocks and the first raw pairs into the tile write in the same cycles, and R beats of a compressed and a raw plane interleaved by the memory reach the plane-buffer encoders together (six words for four). Gather and write-back have the same fault.
     - high
     - Where the input can be held, a raw item waits until the codec pipeline is empty. Fill and gather, which take R beats unheld, give both modes the same latency.
     - Top-level test of frames alternating compressed and raw with the previous frame in the angle engine; unit tests of a raw frame or plane after a compressed one in the cube writer and the Doppler engine.
   * - An abort that resets a block-position counter shifts the positions of chirps of the frame that goes on (``NUM_RX = 4``, the last chirps of frame n still in the range FFT when frame n+1 aborts), so its last block never completes and its slot stays in FRONT.
     - medium
     - The position comes from the chirp number and pair of each beat, and staging writes of an aborted frame are dropped.
     - Unit test of an aborted compressed frame followed by a good one; top-level test of an aborted compressed frame followed by good compressed and raw frames.
   * - The staging memory (seven banks of ``RANGE_MAX`` x 72 bits) and the split snapshot buffer were not in the RAM inventory, and under the half-full rule the staging alone could take 84 macros.
     - medium
     - The inventory lists the mapping the RAM wrapper chooses for both and the macro count of the block.
     - ``make macros`` (304 macros, 28 of them staging) and ``make floorplan`` of the cube writer (92 macros) and the angle engine (24 macros) on the new RTL.
   * - Per-cycle ECC counts of three bits cannot carry the cube writer's staging reads (seven words) beside a tile beat (four words), and the plane buffers' write-back now checks four words. The staging address format and injection were not stated in the architecture.
     - low
     - The event counts are four bits. The specification gives the staging bank and word, its injection and the order of logging.
     - Unit tests of ECC injection into a staging word and into a compressed plane; top-level test of single-bit injection into the staging memory.
   * - The decoded value for an exponent over 9 was not given in the architecture.
     - low
     - The specification decodes it as 9 and sets ``cube_format``.
     - Codec unit test of exponents 10 to 15; top-level test of a block corrupted to exponent 12.
   * - The architecture gave no targets for compressed frames, and a second target 60 dB below a strong one in the same range bin sits near the codec's error floor.
     - low
     - The targets of the requirements hold for compressed frames whose two targets lie in different range bins. The one-bin dynamic range is measured by a sweep and stated as the cost of the mode.
     - ``make release`` (``full_profile_compress``: the 60 dB pair in different range bins detected in every frame), ``make dynamic_range`` (46 dB at ``N = 128`` and 51 dB at the full profile), and ``dv/top/one_bin_compress.f`` at 42 dB.


Compressed planes in pairs
--------------------------

The Doppler fill was changed to take compressed planes in pairs behind one read latency, to meet the plane-read target at ``L = 32``. A reviewer who saw only the requirements and the architecture worked the change through compressed and raw frames in both slots, odd plane counts, held write-back, a reset in mid-pair, the read-tag limit with two planes outstanding and every build and ``L``. It found no deadlock and no wrong result. The faults shown are below.

.. list-table:: Findings on compressed planes in pairs
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - test or run
   * - ``NUM_RX = 4``, ``L = 32``, compressed, a memory that returns a burst of the pair's first plane after all of the second: the pair is allocated only after the write-back of plane ``p - 2``, its first plane is complete about 70 cycles after compute has finished plane ``p - 1``, and compute idles about 9% of the time. The architecture justified the wait with a test (fill plus write-back below one compute time) that does not cover this.
     - medium
     - The architecture gives the right condition and its margins for each build. No requirement target is missed, so the allocation is unchanged, and the idle compute is listed in Known issues. A fallback that takes the first plane alone when compute is close to its end was not built.
     - ``dv/top/chirp_timing_compress_rx4.f`` (4-channel build, reordered reads, ``L = 32``): compute idles about 64 cycles of every 768 by the plane-read phase length, latency 0.62 ms against 0.59 ms raw. The build misses the plane-read target with raw frames as well (Known issues).
   * - A compressed frame after a raw one: its first pair waits for the raw write-back of the previous frame's last planes, so compute may idle once per frame change.
     - low
     - None. It costs at most a few microseconds once per frame change at the full profile.
     - ``dv/top/compress_alternate.f`` (bit-true across both changes), ``make release``.
   * - Write-back held by B responses: with pairs, compute idles after about 2,500 cycles of hold at the full profile instead of about 8,600.
     - low
     - None. It cannot deadlock, because B responses do not depend on the fill.
     - None for compressed frames. ``dv/top/slot_wait_held_plane.f`` holds a write-back burst with raw frames.
   * - The no-deadlock argument said the buffer after the fill pointer holds a plane whose fill is complete. Just after a pair is allocated that buffer is still in fill.
     - low
     - The argument now says the buffer is in fill with every request issued, in compute or in write-back. Progress is not proved, because the engine proof checks safety only.
     - Doppler engine proof in ``make formal`` (safety), and every compressed Doppler unit and top-level test.
   * - What makes a pair was not defined, and the exception for a frame's last plane can never occur, because ``N`` is even.
     - low
     - The architecture defines a pair as planes ``2i`` and ``2i + 1`` of one frame. The RTL keeps the last-plane term, which no legal profile reaches, so it stays a coverage hole.
     - ``make coverage`` of the Doppler engine.

Doppler-division MIMO
---------------------

A reviewer who saw only the requirements and the plan worked cases through its section on Doppler-division MIMO against the rest of the chain. Three high findings changed the plan, and so did two of its three low points. The unit and top-level tests named below pass in ``make test``, and the two release runs at the DDM profile pass in ``make release``.

.. list-table:: Findings on Doppler-division MIMO
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - test or run
   * - ``M = 16`` with the three transmitters of transceiver ``c`` on bands ``4c``, ``4c + 1`` and ``4c + 2`` leaves bands 3, 7, 11 and 15 empty. The empty-band sums are equal at shifts 1, 5, 9 and 13, so a target at ``d = 90`` (``q = 5``, ``j = 10``) is reported at ``d = 26``, every transmitter's channels are taken from the wrong band and the angle is wrong as well. ``M = 4`` with bands 0 and 2 fails the same way.
     - high
     - The profile check refuses a band table whose empty-band mask equals any of its nonzero rotations.
     - Control unit test ``ctrl_ddm`` of the rule at ``M`` = 4, 8 and 16 with refused and accepted masks; top-level ``ddm_refused`` with a refused table (``invalid_config``, frame dropped, next frame good).
   * - ``M = 8`` leaves at least five transmitters disabled. A channel of disabled transmitter 9 that shares a grid cell with a channel of transmitter 1 wrote its zero over transmitter 1's sample in the ascending walk, so the aperture had holes and the peaks and sidelobes were wrong.
     - high
     - The walk skips the channels of disabled transmitters, with no grid write and the valid bit left as it is.
     - Angle unit test ``angle_ddm_disabled`` and top-level ``ddm_disabled_tx`` at ``M`` = 8 and 4, with disabled transmitters sharing grid cells with enabled ones, bit-true against the model and the azimuth of a target against float64.
   * - One DDM plane per buffer paid a read latency every plane. At the DDM profile 256 beats compressed gave about 76% useful plane reads, and 512 raw about 82%, or about 77% with snapshot reads sharing R. The plan's fallback, pairs of planes, had no second free buffer when compute sets the pace.
     - high
     - A plane buffer holds eight consecutive planes in DDM, read and written back as one contiguous run. Compute makes one power row per plane, and the watermark moves by eight range bins.
     - Top-level ``ddm_chirp_timing`` and ``ddm_chirp_timing_compress`` (``L = 256``, 87.6% raw and 87.1% compressed at worst) and ``make release`` at the DDM profile (``L = 256``, 88.2% raw and 87.2% compressed at worst), with plane-read useful beats measured while the angle engine reads snapshots.
   * - The power fold added ``M`` rows that were already shifted and capped to 32 bits, so the sum could need four more bits.
     - low
     - The fold sums before the power shift and the cap.
     - Doppler unit test ``doppler_ddm_power_full_scale`` with power near full scale in every band, bit-true.
   * - Fold-major write-back in the 4- and 8-channel builds took the words of one beat from buffer rows ``L / M`` apart in the same bank, so write-back ran at a half or a quarter of its rate. A compressed plane of the 4-channel build at ``L = 32`` (256 bytes) was smaller than one 16-beat burst.
     - low
     - Compute applies the permutation as it writes into the plane buffer, so write-back reads the buffer in order at full rate. Runs of eight planes make every write-back a whole number of bursts.
     - Doppler unit tests ``doppler_ddm_rx4`` and ``doppler_ddm_rx8`` at ``L = 32``, raw and compressed, with write-back at full rate.

The reviewer also noted that two targets in one range bin whose Doppler bins differ by a multiple of ``L / M`` share a fold cell, so their bands overlap and the decision can be wrong. This is a limit of the mode and not a fault of the plan. The specification states it, and the ambiguity flag marks many such cases.

Review of the Doppler-division MIMO architecture
------------------------------------------------

A second reviewer, given only the requirements and the architecture with its DDM section, worked cases through the section and recomputed its budgets. One finding was high.

.. list-table:: Findings on the DDM architecture
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - test or run
   * - A DDM run lies in the buffer in linear group order, so the permuted result row ``j M + m`` can fall in the bank that compute reads in the same cycle. With ``NUM_RX = 4``, ``L = 128`` and ``M = 8``, plane 1 reads row 40 (bank 0) in the cycle that plane 0 writes bin 3 to row 24 (bank 0). Every build has such profiles, in either FFT output order, and the banks are single port.
     - high
     - An eight-entry result queue and a second compute write port on the plane buffers, so results go into banks that the read is not using and the read never waits.
     - ``doppler_ddm_rate`` (513.0 cycles per plane against 512), ``doppler_ddm``, ``doppler_ddm_rx4``, ``doppler_ddm_rx8`` and ``doppler_ddm_bfp`` bit-true with the plane-buffer port assertions on. ``doppler_planes_second_ecc`` and ``doppler_planes_second_block_ecc`` inject single and double errors into second-port writes.
   * - The compressed snapshot address was given only in its raw form, which for the last cell of the DDM profile points past the compressed cube.
     - low
     - The specification gives ``r * Pc + j * M * NUM_RX * 2`` beside the raw address.
     - ``angle_ddm_compress``.
   * - CFAR at ``F = 8`` with ``Td = 3`` costs more than the 8 cycles per cell of the unit table by the plan's per-row cost, and in the 4-channel build at ``L = 64``, ``M = 4`` a row takes longer than compute's plane, so CFAR paces the back end.
     - low
     - The next row's settings load as the previous row issues its last read (7.86 cycles per cell at ``F = 8``). The pacing is stated in the known issues.
     - ``cfar_ddm`` with its rate checks; the pacing is not measured at the top level.
   * - In the 4-channel build a plane's fold readout and its compute both take ``L`` cycles, so any pipeline cycle of the power accumulator stalls compute.
     - low
     - None. The runs of that build are limited by read latency (55 to 59 cycles per plane against 32 of compute at ``L = 32``), which no target covers.
     - ``doppler_ddm_rx4``.
   * - The architecture called a DDM plane a sixth of a TDM plane.
     - low
     - A twelfth, as every figure already used.
     - none needed.

Review of the velocity-disambiguation plan
------------------------------------------

A reviewer who saw only the requirements and the plan worked cases through its section on velocity disambiguation against the Doppler engine, the angle engine and the budgets. Four findings changed the plan, and the architecture's section on velocity disambiguation carries the fixes. VD is not built, so the tests and runs named below are planned. None of them exists yet and none has run.

.. list-table:: Findings on the velocity-disambiguation plan
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - test or run
   * - Default build, ``L = 128``, with A of a channel group followed by B of the same group. A group keeps its bank for every row, so A's results, written from ``L/2 + 37`` cycles after its first read, go into bank ``g mod 6`` while B reads that bank in every cycle. 27 results (91 at ``L = 256``) meet a read, the eight-entry result queue fills, and compute takes 15% (32%) longer, which moves the frame with 4,096 detections in the far half of range from about 14.4 to 15.7 ms after its last chirp.
     - high
     - Transform ``i`` of a plane is A of group ``i`` for ``i < G`` and B of group ``i - G`` after, so consecutive transforms belong to different groups, transform ``i`` reads bank ``i mod 6`` and its results go to a bank that transforms ``i + 1`` to ``i + 3`` do not read.
     - Doppler unit tests ``doppler_vd_rate`` (default build, ``L`` = 64, 128 and 256, raw and compressed), ``doppler_vd_rx4`` and ``doppler_vd_rx8``, counting stalled reads (none allowed) and compute cycles per plane (those of a TDM plane of the same ``L``), with the plane-buffer port assertions on. Not run.
   * - At ``K = 32`` a detection needs 192 cross products, 384 score terms and 192 rotations, about 770 products. On one multiplier that is about 768 cycles against 512, so 4,096 detections take up to 8.7 ms instead of 5.8 ms. The scores multiply 37-bit cross sums by 16-bit cosines, so the DDM squarers cannot take them over as the plan had it.
     - high
     - A pass (cross products), a score stage and the walk (rotation ahead of calibration), each on its own multipliers and within 512 cycles, run one detection apart over four snapshot buffers. The cross sums are normalized to 18 bits before the scores, and the order of rotation and calibration is fixed.
     - Angle unit test ``angle_vd_rate`` at ``K = 32``, back-to-back detections, raw and compressed, measuring one detection per 512 cycles. Release run ``vd_far_half`` at the VD profile with 4,096 detections in the far half of range, latency reported. Not run.
   * - The transceivers put the idle time before the ramp, so a B ramp starts ``T_B - T_A`` later in its period than an A ramp, and the delay between first samples is ``NUM_TX T_A + (s + 1)(T_B - T_A)``, not ``NUM_TX T_A + s (T_B - T_A)``. The plan's definition gave every slot a common error of ``u / 3840`` turn at the VD profile, 0.23 turn at ``u = 890`` (45 m/s), and the target was reported two wraps low (``k* = 12`` for 14) with its angle corrected by the wrong ``u``. A transceiver model written from the same formula would not show it.
     - high
     - Every delay is defined between first ADC samples, and ``vd_delay`` is ``Delta_0 / (P L/2)`` with ``Delta_s = NUM_TX T_A + (s + 1)(T_B - T_A)``. The specification will state the chirp structure the transceivers drive, and the testbench's transceiver model will drive idle-first chirps timed from chirp periods and idle times.
     - Top-level test ``vd_wrap_edges`` at the VD profile with targets near both edges of the window (``u`` near -1,056 and 991) and at ``u = +-890``, the transceiver model timed from chirp periods and idle times and not from the register formula. Not run.
   * - Hypotheses ``k`` and ``k +- 2`` differ by ``2 (5/12 + s/60)`` turns on slot ``s``, so a noise-free target's runner-up scores 0.754 of the best. A flag set when the runner-up lies within a power-of-two fraction of the best flags every detection.
     - medium
     - The flag is a gap test, set when ``best - runner_up <= best >> t`` or the best is not positive. The architecture gives the noise-free runner-up ratio of the VD profile (0.754) and the ``t`` that follows from it (3), and the specification will state both.
     - Angle unit test ``angle_vd_flag`` and top-level test ``vd_two_wraps``: a clean fast target (flag clear) and two targets of equal power in one cell with different wrap counts (flag set), bit-true against the model. Not run.

Review of the velocity-disambiguation design
--------------------------------------------

A reviewer who saw only the requirements and the architecture worked cases through its section on velocity disambiguation and reported the seven faults below. The architecture and the specification carry the fixes. VD is not built, so none of the tests and runs named below exists and none has run.

.. list-table:: Findings on the velocity-disambiguation design
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - test or run
   * - The section used a twiddle table ``W`` indexed over 1024 entries and a rounding ``round(c, e)`` without defining either. The angle engine's own transforms are 64 x 16 points and a ``RANGE_MAX = 256`` build has no transform above 256 points, so no 1024-entry table was there to reuse. At the VD profile a target at ``u = +100`` (``d = 36``, ``ds = -28``, ``k = 2``) gives ``k* = 2`` with ``W = e^(-j theta)``, but ``k* = -1`` (``u = -92``) with ``W = e^(+j theta)``, scoring 0.92 against a runner-up of 0.752, a gap of 0.18 of the best. The flag stays clear, the record is 192 bins (9.7 m/s) wrong, and the walk doubles each slot's phase. Rounding half up and convergent rounding differ on exact halves.
     - medium
     - The scores and the walk each get an instance of the generated 1024-entry twiddle table (``sgr_fft_twiddle_rom`` at ``SIZE_LOG2 = 10``), the table and sign that the Doppler engine's TDM correction already reads: ``W[t] = e^(-j 2 pi t / 1024)`` in units of 16384, ``W[0] = (16384, 0)``, stated against the forward transform. ``round`` is the block's convergent rounding, which the specification already uses for every stage, and the table index rounds half up as in the TDM correction. The tests use ``u = +-980`` in place of the proposed ``+-1,000``, because ``u = +1,000`` lies outside the VD profile's window, which ends at 991.
     - Angle unit test ``angle_vd_sign`` at the VD profile: targets at ``u = +-100`` and ``+-980`` with ``k*`` against the true wrap count and the rotated A half against float64, and a detection with a cross-product component exactly halfway at its shift ``e``, bit-true against the model. Not run.
   * - It was not stated whether gather can have several detections landing at once, while the text let a snapshot take up to about 1,200 cycles to land, which holds only with two or three landing together. A gather that takes one detection at a time with a 700-cycle landing needs 8.0 ms for 4,096 detections, which with 8.7 ms of Doppler makes 16.7 ms against 15 ms. Three raw snapshots in flight need nine bursts, and no tag limit was stated.
     - medium
     - Gather issues the next detection's reads as soon as the next ring buffer is free and the watermark allows. The angle client keeps the eight tags the memory port gives it now, and the third of three snapshots in flight waits for a tag for its last burst. In a timing model of the ring the rate holds at one detection per 512 cycles while every burst returns within about 1,100 cycles, which lands a snapshot within about 1,200 cycles including that wait. The specification states that the reads of up to four detections can be outstanding within the eight tags.
     - Angle unit test ``angle_vd_rate`` with every angle burst returned about 1,100 cycles after its request, so that snapshots land in about 1,200 cycles: back-to-back VD detections at ``K = 32``, raw and compressed, one detection per 512 cycles and never more than eight angle tags. Not run.
   * - Frame tokens and the angle engine's finished event were not defined through the new stages. If frame f's END token were passed on when gather takes it, while the frame's last VD detection is still in the pass, scores or walk, the header and its B response would come first, the frame-done interrupt would fire and the slot could go BACK to FREE, and up to four records would be written after their header while the walk still read the slot's context.
     - medium
     - Tokens stay in the record unit's token queue in list order, as in TDM. The record unit passes an END token on only after the records of every detection ahead of it, which need that detection's decision and peaks, and after gather reports the frame's last snapshot landed. END leaving the record unit is the finished event. We did not carry the tokens through pass, scores, walk and transforms as proposed, because the queue already gives that order and each stage would need a token path of its own.
     - Angle unit test ``vd_end_token``: an END token directly behind a VD detection while the scores and walk are busy, and an empty VD frame between two frames with detections. Top-level ``vd_end_token`` with the same cases, checking the records before the header and the slot granted to a new frame only after the header's B response. Not run.
   * - A TDM frame of ``L = 128`` followed by a VD frame of ``L = 128`` keeps ``l_log2 = 7`` while the transform drops from 128 to 64 points. An engine that compared ``l_log2`` would not drain the lanes, and the last TDM transform's outputs would be corrupted. The claim of ``L G`` cycles per plane into the next plane left out that drain of about ``L + 37`` cycles, and the power accumulator length and the row mapping depended on the mode in the same way.
     - medium
     - The lanes take the transform size ``l_log2 - vd`` from each plane's job, and the accumulator length and row mapping come from the same job. The lane's rule of a new size only with empty stages drains it, about the old size plus 37 cycles once at each frame boundary where the size changes, which the architecture now states. The specification gives the outcome where two such planes meet.
     - Top-level ``vd_tdm_alternate``: TDM ``L = 128``, VD ``L = 128`` and TDM ``L = 128`` back to back, then VD ``L = 256`` and TDM ``L = 128``, raw and compressed, bit-true, with compute's cycles at each change. Not run.
   * - The check's ``k_lo >= -16`` can never fail for a five-bit two's complement field. No rule refused rates under which two hypotheses of the window are the same: ``vd_delay_step = 0`` (``T_A = T_B``) makes ``S_(k+2) = S_k`` for every ``k``, and ``T_B = 3 T_A`` gives ``Delta_s / T_pair = (7 + s)/24``, so ``k`` and ``k + 24`` tie inside ``K = 32``.
     - medium
     - The clause is gone, and the field width is stated. The check refuses ``vd_delay_step = 0``, one compare in the existing check. We did not build the proposed check of ``K - 1`` steps over twelve accumulators: a frame request one cycle after a commit must be answered against the new profile, so a multi-cycle check would need a new refusal for frames that arrive while it runs. The specification gives the aliasing rule (``rho_j < 1 - 2^-vd_ambig_shift`` for every ``j`` from 1 to ``K - 1``) as a software rule, and Limits the outcome of rates that break it. Equal indices give equal scores, so ``k*`` is the lower ``k`` and the flag is set.
     - Control unit test ``ctrl_vd_rules``: ``vd_delay_step = 0``, ``K`` of 0 and 33, ``k_lo + K - 1 = 16``, ``l_log2 = 5``, ``mimo`` set and a CFAR window over ``L/2`` refused, ``k_lo = -16`` with ``K = 32`` and the rates of ``T_B = 3 T_A`` granted. Angle unit test ``angle_vd_alias`` at ``T_B = 3 T_A`` and ``L = 128``, targets at ``u = 901`` and ``-635``, both ``k* = -10`` with the flag set. Not run.
   * - CI measures latency on 384-chirp frames, but a VD frame of 384 chirps has ``L = 32``, which the check refuses, so the VD latency target had no CI measurement. The smallest legal VD frame is 768 chirps.
     - medium
     - CI runs ``vd_chirp_timing``, two VD frames of ``N = 512`` and ``L = 64`` back to back at full chirp timing (20 and 30 us chirps at 40 Msps), 13.8 M cycles against 8.3 M for ``chirp_timing``, with its latency, useful-beat and overflow checks. ``make release`` keeps the full VD profile.
     - ``vd_chirp_timing`` in ``make test``, and the release runs at the VD profile in ``make release``. Not run.
   * - Two claims held only in the default build: snapshot runs starting on 512-byte boundaries, and four snapshot buffers at no extra macro. At ``NUM_RX = 4`` a snapshot bank grows from 2,048 to 8,192 bits and at ``NUM_RX = 8`` from 4,096 to 16,384 bits, both past the 4,096-bit flop limit, so each build gains macros.
     - low
     - The alignment was already limited to the default build in the architecture, and the specification makes no such claim. The macro claim now names the default build, and the RAM inventory gives the snapshot banks with VD in each build: eight more fakeregfile_64x64 at ``NUM_RX`` of 4 and 8, and in the default build eight fakeregfile_128x64 in place of eight fakeregfile_64x64.
     - ``make macros`` for the default, ``rx8`` and ``rx4`` builds against the inventory, once VD is built. Not run.

Early frame request and table lock
----------------------------------

A granted frame must lock its table banks from the cycle after its first frame-start beat, while control sees the request two cycles after the beat. Ingress now passes ``frame_start_next`` one cycle ahead of the request, and control forms the grant decision early on it. A reviewer who saw only the requirements and the architecture with this change worked a granted frame with a table write at each cycle from two before the beat to three after, refused frames (disabled, invalid regions, no free slot), ``ENABLE`` written around the beat, a slot going FREE in the beat's cycle or the next, a region write while ``ENABLE`` is 0, a commit of a profile on other banks around the beat, an abort followed by a new request on the reused slot, and reset. One finding was shown, and one point was left open.

.. list-table:: Findings on the early frame request
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - test or run
   * - The architecture said that the early decision reads the region check one cycle older than the grant. The check also sizes the cube from the committed profile, which can change while ``ENABLE`` is 1. With a COMMIT in the cycle before the beat, of a profile on bank 1 that does not fit its region where the old one on bank 0 did, an early decision on the old verdict would lock bank 1 and refuse a write at the beat plus one, while the grant refuses the frame. In the opposite case a granted frame's bank would be written at the beat plus one without ``PSLVERR``.
     - high
     - The RTL already runs the profile and size check on the committed profile and sizes of one cycle and registers it twice, so the early decision sees the verdict on the beat's cycle. Only the alignment, overlap and address-space checks reach it one cycle older, and they cannot change while ``ENABLE`` is 1. The architecture now says so.
     - Control unit test ``ctrl_commit_at_beat``: a COMMIT at the beat minus 3 to plus 1, with the new profile fitting and not fitting, against a table write or read of the new bank at the beat minus 2 to plus 3. A probe with the early decision reading a one-cycle-old profile check failed it.
   * - Open point: two frame requests one cycle apart. The documents did not say whether the early decision of the second counts the slot that the first grant takes.
     - low
     - The early decision takes the free slots of the beat's cycle less the slot of a grant in the same cycle, which the architecture states. The assertion ``grant_foretold`` and the sequencer proof check that every early decision equals the grant that follows.
     - ``ctrl_commit_at_beat`` with a second beat 1 to 3 cycles after the first, one slot held or both free, and the first frame aborted in half of the runs; the sequencer proof of ``make formal``.

Ingress flags of a frame that has lost its slot
-----------------------------------------------

A port that has completed frame F stays with F until its own next frame-start beat, while the other ports may already have started frame H in F's slot. Ingress named its late flags (stray beats and excess chirp starts) by slot alone, so they went into H's header and H's abort report. Ingress now keeps a bit per port that marks its frame as gone from its slot, and control takes the marked events into ``ERR_STATUS`` alone. A reviewer who saw only the requirements and the architecture with this change worked a late flag one cycle before, in and after the grant cycle, a flag waiting while the other entries are sent, two grants of one slot while the port is still with F, a port whose frame-start beat meets the grant, a second request one cycle behind a grant, an abort of H around F's late flags, both slots busy, and reset. Fifteen cases came out right. Five findings were shown, and a read of every slot-named event in the RTL found one more fault, the last row.

.. list-table:: Findings on late ingress flags
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - test or run
   * - A port entering the granted frame in its old slot would have its bit set and cleared in one cycle, and the document did not say which wins, or which frame a flag raised with the frame-start beat belongs to.
     - high
     - The architecture states that the same slot is never granted in two consecutive cycles, so the entry cycle never sets the bit, that a port entering in the grant cycle is taken with the slot it enters, and that the bit marks only stray beats and excess chirp starts, which never come with a frame-start beat. Flags raised with a frame-start beat travel with their chirp, as before. The RTL asserts that no port enters a granted slot's new frame in the grant cycle.
     - Unit test ``ingress_gone_frame_start_flags``: a wrong transmit slot on a port's first chirp with its frame-start beat in stage C from the grant cycle to three cycles after it, and for a port joining while its old slot is granted from two cycles before to the grant cycle, and a short last chirp closed by that frame start. The flags must travel with the chirp and never leave as error events. It passes with and without the fix of the last row.
   * - A refused frame start left the port's frame and bit unstated, so its beats could have been read as late flags of F.
     - medium
     - The architecture states that a port that enters a refused frame, or waits after an abort, raises no flags until its next frame-start beat, because its beats are discarded. This was already the RTL's behaviour and did not change.
     - No new test sends stray beats or chirp starts after a refused frame start.
   * - A chirp-buffer double error in a late chirp of an aborted frame, read after the slot was granted again, would flag the new frame.
     - low
     - No change. The error travels in the chirp's descriptor to the cube writer, which takes a range bin only when its frame is the frame of its slot and that frame is not aborted, as the architecture's front-end section states.
     - No new test. The cube writer's live-frame check is tested by ``cube_writer_abort_reuse`` and ``abort_inflight_ddm``.
   * - No cut-off was stated for the flags that reach a frame's header.
     - low
     - No change. The specification states that the header carries the flags that reached the frame before the header was formed, and that the point-cloud writer forms it once the frame is Doppler-complete and its last record has been taken.
     - The top-level ``late_flags_slot_reuse_stray``, ``_excess`` and ``_both`` check that frame 0's header, formed before the late beats, carries none of them.
   * - The grant-cycle rules depended on an unstated delay between ingress and control.
     - low
     - The architecture states that ingress's error events reach control in the cycle in which they leave ingress, with no register between, and that whatever ingress still holds for the slot in the grant cycle and does not send then leaves marked.
     - Unit test ``ingress_late_flags_slot_reuse`` (an entry still waiting at a grant is moved to the marked entry), control unit test ``ctrl_status_only_event``. Unit tests ``ingress_gone_flag_timing`` (one port's flag reaching the framers from three cycles before the grant to six after, and two ports' flags from two before to one after) and ``ingress_gone_entries_at_grant`` (three waiting entries at 16 offsets around the grant). The second is a known failure on its saturation counts, with its late-flag checks passing.
   * - An abort names a slot. After the slot's grant to H, an abort of H also reset a port still with F, so its later stray beats and excess chirp starts were neither counted nor flagged.
     - medium
     - A port whose bit is set is not killed by an abort of its slot, and keeps counting and flagging F until its next frame start. The architecture and specification state this.
     - Top-level ``late_flags_after_abort`` (fails before the fix with ``DROPPED_BEATS`` and ``EXCESS_CHIRPS`` at 0 and no flag in ``ERR_STATUS``). Unit tests ``ingress_gone_abort`` (H aborted by an early start and by an overflow, with the late flags before and after the abort), ``ingress_gone_two_grants`` (slot 0 granted to H and then to J while the port is still with F) and ``ingress_gone_second_request``, all three failing before the fix.
