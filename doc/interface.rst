Shangrao-RSP interface specification
====================================

Shangrao-RSP turns four streams of radar samples into a point cloud in DRAM. It runs on one clock (``clk_i``) with one active-low asynchronous reset (``rst_ni``). Samples arrive on ``NUM_RX/4`` AXI4-Stream ports, are transformed in range and written to a cube slot in DRAM, transformed in Doppler in place, searched by CFAR, and each detection becomes one or two records in a ring. Software controls the block over APB4 and is told about finished frames by ``irq_o``.

This document is written so that a bit-true model and a testbench can be built from it without the RTL. Build parameters are those of the package ``sgr_pkg`` (default build in brackets): ``NUM_RX`` (16), ``NUM_TX`` (12), ``NUM_VCH = NUM_TX * NUM_RX`` (192), ``RANGE_MAX`` (1024), ``LOOPS_MAX`` (256), ``LIST_DEPTH`` (4096). Tested builds use ``NUM_RX`` of 4, 8 and 16, ``RANGE_MAX`` of 256, 512 and 1024 and ``LIST_DEPTH`` of 64 and 4096.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - width
     - direction
     - use
   * - ``clk_i``
     - 1
     - in
     - core clock, 360 MHz target
   * - ``rst_ni``
     - 1
     - in
     - asynchronous reset, active low, released through a two-flop synchronizer
   * - ``s_axis_tvalid_i``, ``s_axis_tready_o``, ``s_axis_tlast_i``
     - ``NUM_RX/4`` each
     - in, out, in
     - one bit per sample port
   * - ``s_axis_tdata_i``
     - ``NUM_RX/4`` x 128
     - in
     - four complex samples per beat
   * - ``s_axis_tuser_i``
     - ``NUM_RX/4`` x 6
     - in
     - frame start, chirp start, transmit slot
   * - ``m_axi_aw*``
     - id 5, addr 40, len 8, size 3, burst 2, cache 4, prot 3
     - out (``awready`` in)
     - write address channel
   * - ``m_axi_w*``
     - data 256, strb 32, last 1
     - out (``wready`` in)
     - write data channel
   * - ``m_axi_b*``
     - id 5, resp 2
     - in (``bready`` out)
     - write response channel
   * - ``m_axi_ar*``
     - id 5, addr 40, len 8, size 3, burst 2, cache 4, prot 3
     - out (``arready`` in)
     - read address channel
   * - ``m_axi_r*``
     - id 5, data 256, resp 2, last 1
     - in (``rready`` out)
     - read data channel
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - 1 each
     - in
     - APB4 control
   * - ``paddr_i``
     - 16
     - in
     - byte address, bits [1:0] ignored
   * - ``pwdata_i``, ``prdata_o``
     - 32 each
     - in, out
     - APB4 data
   * - ``pstrb_i``, ``pprot_i``
     - 4, 3
     - in
     - ``pstrb_i`` must be ``4'hF`` on writes; ``pprot_i`` is ignored
   * - ``pready_o``, ``pslverr_o``
     - 1 each
     - out
     - APB4 response
   * - ``irq_o``
     - 1
     - out
     - level interrupt, ``IRQ_STATUS & IRQ_ENABLE`` not zero

Samples and conventions
-----------------------

A sample is a complex value with 16-bit two's complement I and Q. In every bus beat, memory word and table entry, I is in the low half and Q in the high half of a 32-bit word. Byte order in DRAM is little endian, so the sample at byte address ``a`` has I in bytes ``a`` and ``a+1`` and Q in bytes ``a+2`` and ``a+3``.

The following operations are used throughout. All arithmetic is on exact integers before the operation named.

- ``round(x, s)`` for ``s >= 1`` is convergent rounding (round half to even) of ``x / 2^s``: ``(x + 2^(s-1) - 1 + ((x >> s) & 1)) >> s`` with arithmetic shifts. ``round(x, 0) = x``.
- ``sat16(x)`` clips ``x`` to [-32768, 32767]. A clip sets the overflow flag of the stage that did it.
- ``cmul(a, b, s)`` of two complex values is ``(sat16(round(a.i*b.i - a.q*b.q, s)), sat16(round(a.i*b.q + a.q*b.i, s)))``.
- ``bitrev(p, n)`` reverses the low ``n`` bits of ``p``.

Sample streams
--------------

Each port carries four receive channels. Beat ``k`` of a chirp on port ``p`` holds sample ``k`` of receive channels ``4p`` to ``4p+3``, channel ``4p+j`` in ``tdata[32j+31:32j]``. ``s_axis_tready_o`` is high whenever the block is out of reset, because the transceivers cannot be throttled. It is low while the block is in reset and during the two cycles of the reset synchronizer.

.. list-table:: TUSER and TLAST
   :header-rows: 1

   * - signal
     - meaning
   * - ``tuser[0]``
     - first beat of a frame; implies ``tuser[1]``
   * - ``tuser[1]``
     - first beat of a chirp
   * - ``tuser[5:2]``
     - transmit slot of the chirp, read on its first beat, 0 to ``NUM_TX-1``
   * - ``tlast``
     - last beat of a chirp, expected on beat ``N-1``

A frame is ``L * NUM_TX`` chirps of ``N`` beats per port, where ``N`` and ``L`` come from the profile latched at the frame start. Chirp ``c`` of a frame is loop ``c / NUM_TX`` and must carry transmit slot ``c mod NUM_TX``. The four ports are one stream of chirps. Chirp ``c`` is complete when every port has closed its chirp ``c``, and it is then processed as one unit of ``NUM_RX`` channels.

A DDM frame (see Doppler-division MIMO) is ``L`` chirps. Chirp ``c`` is loop ``c`` and must carry transmit slot 0. The rules below apply to it with ``L`` chirps in place of ``L * NUM_TX``: a nonzero slot is a slot error, a frame start on a port before its ``L``-th chirp aborts the frame, and chirps after the ``L``-th are excess chirps.

A VD frame (see Velocity disambiguation) is framed and checked exactly as a TDM frame of ``L`` loops.

Framing on each port follows these rules:

- A chirp is open from its chirp start until it closes. It closes normally on its ``N``-th beat, whether or not that beat has ``tlast``.
- ``tlast`` before beat ``N-1`` closes the chirp as short. The missing samples are zero and the frame is flagged ``chirp_short``.
- A chirp start on a port whose chirp is still open closes the open chirp as short first. If that was the port's last chirp of the frame, the frame completes on that port and is not aborted.
- An open chirp that has had no beat for ``chirp_timeout`` cycles (profile field, 0 disables the timer) closes as short.
- Beats after a chirp has closed and before the next chirp start are dropped, counted in ``DROPPED_BEATS`` and flag the frame ``chirp_long``.
- A transmit slot other than the expected one on any port writes the whole chirp (all channels) as zeros at the expected chirp index and flags ``slot_error``. Its DC sums are zero. Ports that disagree on the frame or chirp number of one chirp-buffer half flag ``slot_error`` the same way.
- Chirp starts on a port after it has delivered all ``L * NUM_TX`` chirps of a frame, and before its next frame start, are dropped with their beats and flag the last frame ``excess_chirps``. ``EXCESS_CHIRPS`` counts one for each such chirp start on each port, so an excess chirp sent on all ``NUM_RX/4`` ports counts ``NUM_RX/4``.

A few boundary cases follow from these rules:

- An open chirp times out when ``chirp_timeout`` cycles have passed since its last beat and the next cycle brings no beat.
- Beats that belong to no granted frame (before the first frame start, or of a refused or aborted frame) are discarded and not counted. A chirp start with no open frame is discarded with its chirp.
- Beats of excess chirps are not counted in ``DROPPED_BEATS``. Stray beats after a port's last chirp and before its next frame start count in ``DROPPED_BEATS`` and flag the completed frame ``chirp_long``.

The first frame-start beat on any port, while no frame is open, asks the frame sequencer for a frame. The request is answered in the same cycle with a slot and a frame number, or refused (see frame sequencing). A refused frame is dropped: every beat of it on every port is discarded until the next frame start. A frame-start beat on a port that has started but not finished the current frame aborts the open frame and then asks for a new one. A frame-start beat on a port that has finished the current frame, while other ports are still in it, starts that port's part of the next frame. A port still inside frame F that sees its frame start after another port has already started frame G aborts F and joins G, with no further request. For a refused frame, each port's first frame start joins the refused frame and a second one makes a new request.

A sample whose I or Q (or both) is full scale (-32768 or 32767) counts one ADC saturation for its channel. Only samples stored into a chirp count. A chirp zeroed for a slot error counts the samples of every port, including the port whose slot was wrong. The counts of the last received frame are readable in ``ADC_SAT[x]``, saturating at 0xFFFF. Their exact total, saturating at ``2^32 - 1``, goes into the frame header, and a total above zero sets ``adc_saturation``.

Chirp buffer
~~~~~~~~~~~~

The chirp buffer holds two chirps, one half each, with one bank per port. Chirps are numbered across frames, and chirp ``c`` is written to half ``c mod 2``. A new frame continues the numbering of the port that requested it (the lowest-numbered port when several ask in the same cycle), and every port of the frame follows it. A port's chirp start takes its bank of the half, and the chirp is complete when it has closed on every port. The repair unit reads a chirp once it is complete and the read of the chirp before it has ended. A read takes ``F = N * NUM_RX / 2`` cycles while the range path behind it keeps up. A half is released as a whole when its read has ended.

A chirp start into a half that has not been released is an overflow. It aborts the frame that the chirp belongs to, which for a frame-start beat is the new frame. The overflowing chirp start takes no chirp number, so the port's next chirp start, which is also the first of a new frame, goes to the same half. When two frames are open, because some ports have started the next frame while others still finish the previous one, the other frame goes on and completes. A port that reaches its frame start for a frame that was aborted before the port entered it discards its beats until its next frame start, which makes a new request, as for a refused frame.

For every chirp ``c``, let ``S(c)`` be its earliest chirp start on any port and ``C(c)`` the cycle in which it closes on the last port. The read of chirp ``c`` ends at ``E(c) = max(C(c), E(c-1)) + F``. A stream never overflows when every chirp start comes at least 16 cycles after the read of the chirp two before it has ended, ``S(c+2) >= E(c) + 16``. The 16 cycles cover the pipeline from a close to its read and from the read's end to the release. A stream whose ``S(c+2)`` comes before ``E(c)`` always overflows. In between, either outcome can happen. The rule holds across frame boundaries with ``N`` unchanged, so the next frame needs no other gap.

For a stream with a fixed chirp period this gives two limits. ``T`` is the time from one chirp start to the next on one port, ``A`` the time from a chirp's start to its close on one port (``N`` beat intervals for a chirp that closes on its ``N``-th beat), and the skew how far the latest port's start of a chirp lags the earliest.

- ``T >= F``, so that the reads keep pace with the chirps.
- The skew is at most ``2T - A - F - 16``. Chirp ``c + 2`` starts on the earliest port ``2T`` after chirp ``c`` did, and by then chirp ``c`` must have closed on the latest port (skew plus ``A``) and been read out (``F`` more).

Where the period changes, as at a frame boundary, the first rule above applies with the actual chirp starts. At the full profile (``N = 512``, 20 us chirps at 360 MHz) the skew limit is 14,400 - 512 - 4,096 - 16 = 9,776 cycles when ports deliver one beat per cycle. Transceivers at 40 Msps deliver a beat every 9 cycles, so ``A`` is 4,608 and the skew limit 5,680 cycles. A chirp that closes by the chirp timeout, or only at the port's next chirp start, has a longer ``A``.

These limits assume that the cube writer is never held back by the memory port. A memory that holds back cube writes long enough delays the reads, and the overflow rule then aborts the frame whose chirp meets an unreleased half.

A change of ``N`` between frames needs an idle gap, because the range FFT takes a new size only once its lanes are empty. The first frame-start beat of the new frame, on any port, must come at least ``G = 2 * F_old + N_old + 64`` cycles after the last chirp of the previous granted frame has closed on every port, with ``N_old`` and ``F_old`` that frame's. That is 17,472 cycles from ``N = 1024`` at ``NUM_RX = 16``. A refused frame writes no chirp and does not count as the previous frame. The bound is reached as follows:

- When the last chirp ``g`` of the previous frame closes on the last port, it is complete. The half of chirp ``g`` was released before the earliest port started ``g``, so the read of chirp ``g - 2`` had ended, and chirp ``g - 1`` had closed on every port before that port started ``g``. The reads of ``g - 1`` and ``g`` therefore end within ``2 * F_old``.
- The lanes then empty. At ``N_old = 1024`` the first chirp of a new size was measured to be read 1,058 cycles (``N_old + 34``) later than it would be without the change. ``N_old + 64`` leaves 30 cycles for that and for the pipeline of the first rule.
- The new frame therefore finds both halves released and the lanes idle, as after reset, and the first rule applies to it from its first chirp.

A frame that starts inside the gap either completes with its first reads delayed, or is aborted by the overflow rule where one of its chirps meets an unreleased half. No sample of either frame is written in the wrong place.

Profile and frame sequencing
----------------------------

Software writes the profile into a staging set of registers and then writes ``CTRL.COMMIT``, which copies the whole set into the committed profile in one cycle, the access cycle of the write. A read of the committed profile in any later access returns the new set. A frame request latches the committed profile into the frame context of the slot it takes. The set a frame gets is the committed profile as it stood in the cycle of the frame's first accepted frame-start beat, so a commit in that cycle or in any later cycle gives the frame the previous committed set. Every unit reads the context of its frame's slot, so a profile change never reaches a frame in flight.

The DRAM regions are held in registers outside the profile (see register map). They can be written only while ``CTRL.ENABLE`` is 0 and ``STATUS.IDLE`` is 1, and a write at any other time is refused with ``PSLVERR``.

A frame request is granted when all of the following hold, and is refused otherwise:

- ``CTRL.ENABLE`` is 1;
- a cube slot is FREE (slot 0 is taken first when both are FREE);
- the committed profile that the frame gets is valid: ``n_log2`` in 7 to ``log2(RANGE_MAX)``, ``l_log2`` in 5 to 8, ``2*(cfar_gd + cfar_td) + 1 <= L`` with ``cfar_td >= 1`` and ``cfar_gd <= 4`` and ``cfar_td <= 16``, ``cfar_gr <= 4``, ``cfar_tr <= 16``, ``2*(cfar_gr + cfar_tr) + 1 <= N``, ``cfar_mode`` not 3, and with ``cfar_range_en`` set also ``cfar_tr >= 1`` and ``1 <= cfar_os_k <= 2*cfar_tr``;
- for a DDM profile also the rules of the next list, and for a VD profile those of the list after it;
- the regions are valid: every base 4 KiB aligned, ``CUBE_SIZE`` and ``POWER_SIZE`` multiples of 4 KiB, ``RING_SIZE`` a multiple of 32 bytes with ``RING_SIZE >= 32 + 2 * LIST_DEPTH * 16``, ``N * L * NUM_VCH * 4 <= CUBE_SIZE`` (``N * L * NUM_VCH * 2`` with ``compress`` set), ``N * L * 4 <= POWER_SIZE``, and no two of the five regions (cube 0, cube 1, power 0, power 1, ring, each from its base over its size) overlapping.

A DDM profile (``mimo`` = 1) is valid only when all of the following hold, with ``M = 2^ddm_bands``, ``F = L / M`` and the empty-band mask ``E`` of ``M`` bits, bit ``e`` set when no enabled transmitter has band ``e``:

- ``ddm_bands`` in 2 to 4 and ``l_log2 - ddm_bands >= 3`` (``F >= 8``);
- ``tx_band[k] < M`` for every ``k`` with ``tx_enable[k]`` set, and no two enabled transmitters on one band;
- ``E`` is not zero;
- ``E`` differs from each of its rotations by 1 to ``M - 1`` bit positions within its ``M`` bits;
- ``2*(cfar_gd + cfar_td) + 1 <= F``, which replaces the rule against ``L``; the other CFAR rules are those of TDM;
- the regions hold ``N * L * NUM_RX * 4 <= CUBE_SIZE`` (``N * L * NUM_RX * 2`` with ``compress`` set) and ``N * F * 4 <= POWER_SIZE``, which replace the cube and power rules above.

A profile with no transmitter enabled has every band empty and fails the rotation rule. In a TDM profile (``mimo`` = 0) the DDM fields are neither checked nor used.

A VD profile (``vd`` = 1) is valid only when all of the following hold, with ``vd_k_lo`` read as a 5-bit two's complement value (-16 to 15):

- ``mimo`` is 0, so a profile with both ``vd`` and ``mimo`` set is refused;
- ``l_log2`` in 6 to 8 (``L/2 >= 32``, so a VD frame has at least 768 chirps);
- ``2*(cfar_gd + cfar_td) + 1 <= L/2``, which replaces the rule against ``L``; the other CFAR rules are those of TDM;
- ``vd_k_count`` in 1 to 32 and ``vd_k_lo + vd_k_count - 1 <= 15``;
- ``vd_delay_step`` is not 0;
- the regions hold ``N * (L/2) * 4 <= POWER_SIZE``, which replaces the power rule above. The cube rule is that of TDM.

``vd_delay``, ``vd_slot_step`` and ``vd_ambig_shift`` are not checked, and ``vd_delay_step`` only against 0. The aliasing rule of Velocity disambiguation is left to software. With ``vd`` = 0 the VD fields are neither checked nor used. A VD profile that breaks any of these rules is an invalid profile like any other: the frame is refused and sets ``ERR_STATUS.invalid_config``.

``ENABLE``, the regions and the slot states are also taken as they stood in the cycle of the frame's first accepted frame-start beat, so an ``ENABLE`` write, a region write or a slot going FREE in that cycle or later does not change the answer or the refusal reasons. A slot given to a frame counts as taken from that frame's beat on, even for a second frame whose beat follows one or two cycles later.

A refused frame is counted in ``FRAMES_DROPPED``, sets ``IRQ_STATUS.FRAME_DROPPED`` and the reason bit in ``ERR_STATUS``, and takes no slot and no frame number. A granted frame gets the next frame number (the first frame after reset is 0, 16 bits, wrapping) and its slot goes from FREE to FRONT.

.. list-table:: Slot states
   :header-rows: 1

   * - transition
     - when
   * - FREE to FRONT
     - a frame request is granted
   * - FRONT to BACK
     - the B response of the frame's last cube write has returned
   * - FRONT to FREE
     - the frame was aborted and every cube write of it that was issued has its B response
   * - BACK to FREE
     - the frame is Doppler-complete, the angle engine has received the data of its last snapshot read, and its header write has its B response

A slot freed by a B response reads FREE from the fifth cycle after that response's handshake. The response is that of the header's last write for BACK to FREE, and that of the aborted frame's last cube write for FRONT to FREE. A frame whose first accepted frame-start beat comes five or more cycles after the handshake can be granted the slot, one whose beat comes at most four cycles after it is not, and a ``STATUS`` read shows the slot FREE from a setup cycle five cycles after the handshake on. When the memory port holds back an erroring B response for a read error (see AXI master), that response and every one behind it are late by the cycles it is held.

Frames enter the back end in the order of their numbers. The Doppler engine takes the oldest BACK frame it has not processed. It may start frame n+1 while the angle engine and the point-cloud writer still work on frame n.

An aborted frame gets no header. ``FRAMES_ABORTED`` counts it once, ``IRQ_STATUS.FRAME_DROPPED`` is set, and its reason sets ``ERR_STATUS.abort_early_start`` (a frame start on a port that had not finished the frame) or ``ERR_STATUS.abort_overflow`` (a chirp buffer overflow). When both happen to the frame in the same cycle, both bits are set. Every chirp carries its frame number from the chirp buffer to the cube writer, and the cube writer discards every sample of an aborted frame, including chirps still in the repair unit or the FFT when the abort happened. A cube W beat of an aborted frame that is first offered seven or more cycles after the beat that aborted the frame has ``WSTRB`` zero. When both open frames are aborted in the same cycle, this holds for the frame in slot 1 from the eighth cycle. An earlier beat keeps its strobes while ``WREADY`` holds it, and writes only into the frame's own slot, which is not granted again before the beat's B response. No sample of an aborted frame ever lands in another frame's cube.

A change of ``N`` from one frame to the next needs the idle gap ``G`` of the chirp buffer section before the new frame starts. A frame that starts inside the gap, or whose ports break the skew limit, is aborted by the overflow rule where one of its chirps finds its half unreleased, and the other open frame is not affected.

A frame refused while its ports are still streaming does not count as an open frame for ``STATUS`` bit 6 or ``STATUS.IDLE``. Because ``ENABLE`` is 0 after reset, a frame start before software has set it is refused and counted.

``CTRL.ENABLE`` is the halt control. With ``ENABLE`` at 0 new frames are refused, frames in flight finish, and ``STATUS.IDLE`` rises when both slots are FREE, the ingress has no open frame and no AXI transaction is outstanding. ``rst_ni`` may be asserted while traffic is in flight only if the AXI slave path (interconnect and memory controller) is reset with the block. Otherwise software must clear ``ENABLE`` and wait for ``IDLE`` first, because a reset leaves a half-written burst and outstanding responses in the slave that the block, after reset, cannot tell from new ones.

DRAM layout
-----------

Cube slot ``s`` starts at ``CUBE_BASE[s]``. It holds ``N`` planes, one per range bin. With ``P = L * NUM_VCH * 4`` bytes, plane ``r`` starts at ``CUBE_BASE[s] + r * P``.

- After the cube writer, the sample of chirp ``c`` and receive channel ``x`` in plane ``r`` is at ``(c * NUM_RX + x) * 4`` inside the plane. With ``c = l * NUM_TX + m`` and virtual channel ``v = m * NUM_RX + x``, that is ``(l * NUM_VCH + v) * 4``, so the plane is ``[loop][virtual channel]``.
- After the Doppler engine, the same place holds Doppler bin ``d`` instead of loop ``l``, in natural FFT order (bin ``d`` is velocity index ``d`` for ``d < L/2`` and ``d - L`` otherwise).

The power map of slot ``s`` starts at ``POWER_BASE[s]`` and holds one 32-bit word per cell, cell ``(r, d)`` at ``POWER_BASE[s] + (r * L + d) * 4``.

A DDM frame has ``NUM_RX`` channels per chirp in place of ``NUM_VCH``, so ``P = L * NUM_RX * 4``:

- After the cube writer, the sample of chirp ``c`` and receive channel ``x`` in plane ``r`` is at ``(c * NUM_RX + x) * 4`` inside the plane, as above.
- After the Doppler engine the plane is fold-major. With ``F = L / M``, bin ``b = m * F + j`` (band ``m``, fold cell ``j``) is row ``j * M + m``, so the sample of bin ``b`` and channel ``x`` is at ``((j * M + m) * NUM_RX + x) * 4``.
- The power map holds ``F`` cells per range bin, cell ``(r, j)`` at ``POWER_BASE[s] + (r * F + j) * 4``.

A VD frame has the plane size and cube-writer layout of TDM. After the Doppler engine, row ``2d`` of a plane holds bin ``d`` of profile A and row ``2d + 1`` bin ``d`` of profile B, ``d = 0..L/2-1`` in natural FFT order, so the sample of bin ``d``, profile ``h`` (0 for A, 1 for B) and virtual channel ``v`` is at ``((2d + h) * NUM_VCH + v) * 4`` inside the plane. The power map holds ``L/2`` cells per range bin, cell ``(r, d)`` at ``POWER_BASE[s] + (r * L/2 + d) * 4``.

The point-cloud ring occupies ``RING_SIZE`` bytes from ``RING_BASE``. Each frame puts a 32-byte header followed by its 16-byte records, one after another, into the ring. Any header or record that passes the end of the ring continues at ``RING_BASE``.

.. list-table:: Frame header (little-endian 32-bit words)
   :header-rows: 1

   * - word
     - content
   * - 0
     - frame number
   * - 1
     - number of records that follow
   * - 2
     - detections kept in the list (at most ``LIST_DEPTH``)
   * - 3
     - detections dropped beyond ``LIST_DEPTH``, saturating at 65,535
   * - 4
     - error flags of the frame (layout as ``ERR_STATUS[11:0]``)
   * - 5
     - ``n_log2`` in [3:0], ``l_log2`` in [7:4], cube slot in [8], ``compress`` in [9], ``mimo`` in [10] (1 for DDM), ``ddm_bands`` in [13:11] (0 in a TDM frame), ``vd`` in [14] (1 for VD), zero in [15], interference runs of the frame in [31:16] (saturating at 65,535)
   * - 6
     - total ADC saturation count of the frame, saturating at ``2^32 - 1``
   * - 7
     - ``0x48535253``

.. list-table:: Record (little-endian 32-bit words)
   :header-rows: 1

   * - word
     - content
   * - 0
     - range bin in [9:0], wrap count in [15:10] (VD only), Doppler bin in [23:16], peak index in [24] (0 first, 1 second), flags in [31:25]
   * - 1
     - azimuth in [15:0], elevation in [31:16], signed, in 1/256 of an FFT bin
   * - 2
     - SNR in [15:0] (unsigned, log2 in 1/16 steps), zero in [31:16]
   * - 3
     - cell power

Record flags: bit 25 is set on the first record of a detection that has a second record, and bit 26 is set when the angle calculation of the detection saturated. Bit 27 is the ambiguity flag of a DDM or VD detection (see Angle), set or clear on both of its records alike, and is 0 in a TDM frame. In a DDM frame the Doppler bin is ``j + q* * F`` and the cell power is the folded power. A DDM bin is one of ``L`` bins over the chirp rate, while a TDM bin is one of ``L`` bins over the loop rate of ``NUM_TX`` chirps, so at the same ``L`` and chirp period a DDM bin spans ``NUM_TX`` times the speed of a TDM bin. Software tells the two apart by bit 10 of header word 5.

In a VD frame the Doppler bin is ``d`` (0 to ``L/2 - 1``), bits [15:10] hold the wrap count ``k*`` as a 6-bit two's complement value, and the cell power is the power summed over both profiles. Both records of a detection carry the same ``k*``. Software's velocity index is ``u = ds + k* * L/2``, with ``ds = d`` for ``d < L/4`` and ``d - L/2`` otherwise. One bin is a Doppler frequency of ``1 / (T_pair * L/2)``, with ``T_pair`` the loop-pair period (see Velocity disambiguation). Bits [15:10] are zero in TDM and DDM records, and bit 14 of header word 5 marks a VD frame.

Ring pointers
~~~~~~~~~~~~~

``RING_WR_PTR`` and ``RING_RD_PTR`` are byte offsets in bits [30:0] with a wrap bit in bit 31 that toggles each time an offset passes the ring end. The ring is empty when the two are equal and full when the offsets are equal and the wrap bits differ. The block owns the bytes from ``RING_WR_PTR`` up to ``RING_RD_PTR`` (modulo the ring), software owns the rest.

The writer reserves the header of a frame when its first record or its end arrives, writes the records in order, and writes the header last. It never writes a byte that is not free, so it stalls until software moves ``RING_RD_PTR``. ``STATUS.RING_FULL`` is 1 in each cycle in which the writer holds back a header or a record for lack of free ring bytes, whatever the pointers show, and 0 otherwise. A frame of ``2 * LIST_DEPTH`` records and a header always fits in an empty ring because of the minimum ring size, so an exactly full ring is no deadlock. ``RING_WR_PTR`` moves past the whole frame, and ``IRQ_STATUS.FRAME_DONE`` is set, only after the header's B response. Software reads frames from ``RING_RD_PTR`` to ``RING_WR_PTR`` and then writes ``RING_RD_PTR``.

AXI4 master
-----------

The block uses one AXI4 master with 256-bit data, 40-bit addresses and 5-bit IDs.

- Every burst is INCR (``AxBURST = 1``), full width (``AxSIZE = 5``), 1 to 16 beats, with ``AxCACHE = 4'b0011`` and ``AxPROT = 0``, and no burst crosses a 4 KiB boundary. The memory port splits a longer or crossing request into several bursts.
- Writes use one fixed AWID per client: 0 cube writer, 1 Doppler engine, 2 point-cloud writer. ``WSTRB`` is all ones except for ring writes, which write whole 16-byte records and headers, and except for cube beats of an aborted frame (see profile and frame sequencing). The first W beat of a burst comes no earlier than the cycle after its ``AWVALID`` rises and never waits for ``AWREADY``, as AXI requires, so a slave that holds ``AWREADY`` until it sees W data does not deadlock. Up to 16 write bursts are outstanding, and at 16 the next AW is held. The Doppler engine and the point-cloud writer together hold at most 12 of them, counting both pieces of a request split at 4 KiB, so a slave that holds back their B responses can never keep cube writes waiting for a free place.
- Requests are 32-byte aligned. The memory port takes each client request into a one-entry register of that client, where it waits at least one cycle, and each direction grants at most one request from these registers every two cycles.
- Reads use ARIDs 0 to 31 as tags. A tag is taken per AXI burst when the request is granted and freed on the burst's last R beat. Every outstanding read burst has its own ARID, at most 24 for the Doppler engine and 8 for the angle engine. R beats may return in any order across IDs and may interleave beat by beat. ``RREADY`` is high out of reset, because every read's destination is reserved before it is issued.
- The cube writer has priority over the Doppler engine, which has priority over the point-cloud writer. Reads of the two read clients are granted round robin.
- A SLVERR or DECERR response is counted in ``AXI_ERR_COUNT`` (once per erroring R beat or B response), its client, direction and burst address are logged in ``AXI_ERR_INFO`` and ``AXI_ERR_ADDR``, and the frame is flagged ``axi_error``. ``AXI_ERR_INFO.CLIENT`` is the client number of the traffic table below, the same in both directions, and ``WRITE`` is 1 for a B response. When a read and a write error arrive in the same cycle the read error is logged first and ``BREADY`` may drop for a cycle. ``RREADY`` never drops out of reset. The data of an erroring read are used as returned.
- The useful-beat ratio of a client over an interval is the increase of its ``MEM_BEATS`` divided by the increase of its ``MEM_ACTIVE`` over that interval, so it is the share of the client's active cycles in which one of its data beats moved. The plane-read phase of a frame runs from the Doppler engine's first read request of the frame to the last R beat of its plane ``N - 1``, and the cube-write phase from the cube writer's first write request of the frame to the B response of its last cube write. The Doppler read client (3) must reach at least 80% over the plane-read phase and the cube writer (0) at least 70% over the cube-write phase.
- Ownership of DRAM changes hands only on B responses, never through AXI ordering. The Doppler engine reads a cube slot only after its last cube write's B response, the angle engine reads plane ``r`` only after the watermark count of its slot exceeds ``r`` (the watermark count is the number of leading planes, from plane 0, whose write-back and power row have all their B responses, and the frame is Doppler-complete when it reaches ``N``; in a DDM frame it moves from ``8i`` to ``8i + 8`` once every write-back burst of planes ``8i`` to ``8i + 7`` and their eight power rows have their B responses), and a slot is reused only after its last snapshot data has returned.

.. list-table:: Traffic per client
   :header-rows: 1

   * - client
     - number
     - direction
     - bursts
   * - cube writer
     - 0
     - write, ID 0
     - 8 beats (256 bytes) per range bin and tile, at ``CUBE_BASE[s] + r * P + t * 256`` for tile ``t`` of ``64 / NUM_RX`` chirps, or of ``128 / NUM_RX`` chirps at ``r * Pc`` in a compressed frame, with the plane size of the frame's mode
   * - Doppler write-back
     - 1
     - write, ID 1
     - 16-beat bursts at 512-byte steps over the contiguous plane; each power row as one burst of ``L / 8`` beats, or two 16-beat bursts for ``L = 256``; a waiting power row goes before a waiting write-back burst. DDM: 16-beat bursts at 512-byte steps over each run of eight planes, ``8 * P`` bytes (``8 * Pc`` compressed) from ``CUBE_BASE[s] + 8i * P`` (``8i * Pc``); each power row as one burst of ``F / 8`` beats. VD: planes as in TDM; each power row as one burst of ``L / 16`` beats
   * - point-cloud writer
     - 2
     - write, ID 2
     - records and headers, partial strobes
   * - Doppler plane fill
     - 3
     - read
     - 16-beat bursts over the contiguous plane. DDM: 16-beat bursts at 512-byte steps over each run of eight planes, as write-back
   * - angle snapshot gather
     - 4
     - read
     - ``NUM_VCH * 4`` bytes at ``CUBE_BASE[s] + r * P + d * NUM_VCH * 4``, or ``NUM_VCH * 2`` bytes at ``CUBE_BASE[s] + r * Pc + d * NUM_VCH * 2`` in a compressed frame. DDM: ``M * NUM_RX * 4`` bytes at ``CUBE_BASE[s] + r * P + j * M * NUM_RX * 4``, or ``M * NUM_RX * 2`` bytes at ``CUBE_BASE[s] + r * Pc + j * M * NUM_RX * 2`` compressed. VD: ``2 * NUM_VCH * 4`` bytes at ``CUBE_BASE[s] + r * P + 2d * NUM_VCH * 4``, or ``2 * NUM_VCH * 2`` bytes at ``CUBE_BASE[s] + r * Pc + 2d * NUM_VCH * 2`` compressed

Signal processing
-----------------

Every value below is an exact integer. Where a step can clip, the clip sets the overflow flag named with it, and the flag goes into the frame's error flags.

DC removal and window
~~~~~~~~~~~~~~~~~~~~~

For each chirp and channel the ingress sums the ``N`` samples, I and Q separately, after zero fill of a short chirp. The DC estimate is ``dc = round(sum, n_log2)``, per component. The sums are taken from the samples as they arrive, before the chirp buffer, so a chirp-buffer word read back with a double error goes on as read while the DC estimate stays that of the samples received. Each sample ``x[n]`` becomes ``y[n] = sat16(x[n] - dc)``, per component. Interference repair turns ``y[n]`` into ``r[n] = round(y[n] * g[n], 15)`` per component, with the repair gain ``g[n]`` defined below (32768 where nothing is repaired, so ``r = y``). The window then gives ``z[n] = sat16(round(r[n] * w[n], 15))`` per component, with ``w[n]`` the 16-bit unsigned range window coefficient (32768 is a gain of one) from the bank the profile selects. Clips here set ``range_overflow``.

Interference repair
~~~~~~~~~~~~~~~~~~~

Repair runs per receive channel over the samples ``y[n]``, ``n = 0..N-1``, of each chirp in order, including zero-filled and zeroed chirps, and carries its state from one chirp of a channel to the next chirp of the same channel. With ``repair_en`` at 0 every gain is 32768, the counts do not move and the saved state of every channel processed becomes not valid.

For each sample:

- The magnitude is ``m = max(|y.i|, |y.q|) + (min(|y.i|, |y.q|) >> 1)``, 0 to 49,152.
- The scaled magnitude is ``t = repair_thresh * m``. ``repair_thresh`` is the threshold factor in 1/16 steps (48 is 3.0).
- The state is ``H``, the envelope times ``repair_thresh``, 24 bits unsigned, and a mode of NORMAL, BURST or TRACK with a burst length ``b``.
- The sample is a hit when ``16 * m > H``.

The mode and ``H`` step as follows, with ``H`` and the mode before the sample deciding:

.. list-table::
   :header-rows: 1

   * - mode
     - sample
     - sample is zeroed
     - next mode
     - next ``H``
   * - NORMAL or BURST
     - hit, and ``b < repair_max_burst`` (``b`` is 0 in NORMAL)
     - yes
     - BURST, ``b + 1``
     - ``H``
   * - NORMAL or BURST
     - hit, and ``b >= repair_max_burst``
     - no
     - TRACK
     - ``(15 * H + t) >> 4``
   * - NORMAL or BURST
     - not a hit
     - no
     - NORMAL, ``b = 0``
     - ``(15 * H + t) >> 4``
   * - TRACK
     - hit
     - no
     - TRACK
     - ``(15 * H + t) >> 4``
   * - TRACK
     - not a hit
     - no
     - NORMAL, ``b = 0``
     - ``(15 * H + t) >> 4``

So a burst ends when the samples fall back below the threshold, or after ``repair_max_burst`` zeroed samples, after which the envelope tracks the magnitude with no zeroing until a sample falls below the threshold. A run of zeroed samples is therefore never longer than ``repair_max_burst``, and a strong target that appears suddenly and stays above the threshold is zeroed for exactly that many samples. A target whose magnitude dips below the threshold in TRACK can start a new run. With ``repair_max_burst`` at 0 nothing is ever zeroed.

A channel whose saved state is not valid (after reset, or after a chirp with ``repair_en`` at 0) starts its chirp in NORMAL with ``H = t`` of its sample 0, so the envelope is seeded from its own data. A channel with a valid saved state starts its chirp with the ``H``, mode, ``b`` and taper position saved at the end of its previous chirp, so a burst that straddles a chirp boundary stays zeroed, and the trailing taper continues, on both sides of it.

The gain ``g[n]`` is 0 for a zeroed sample. Around each run of zeroed samples a raised-cosine taper of ``K = min(repair_taper, 32)`` samples is applied on both sides. A sample that is not zeroed and lies ``j`` samples (``1 <= j <= K``) before the first or after the last zeroed sample of a run gets the taper gain ``c(K, j) = floor(16384 * (1 - cos(pi * j / (K + 1))) + 0.5)``, and a sample under two tapers gets the smaller gain. Every other sample has ``g = 32768``. The leading taper reaches back only within the same chirp of the channel, because the earlier chirp has already gone to the range FFT. The trailing taper counts on across the chirp boundary, and the saved distance ``j`` is used with the ``K`` of the next chirp, so a profile with a shorter taper ends it once ``j`` passes its ``K``. ``c(K, j)`` comes from a constant table of the 528 pairs ``1 <= j <= K <= 32``.

Per frame the unit counts the runs of zeroed samples (a run that continues from the previous chirp of the channel is counted once, in the frame where it starts) and the zeroed samples, over all channels and chirps of the frame. The counts start from zero at the first chirp of each frame and are given after its last chirp. A frame whose last chirp never comes gives no counts. Of an aborted frame, every chirp that all ports closed before the abort still passes the unit and updates the saved state, including a chirp that is still in the chirp buffer or being read when the abort comes. A chirp that is still open on any port at the abort is discarded and changes no state. A frame with ``repair_en`` at 0 counts zero. The counts of the last received frame are readable in ``REPAIR_BURSTS`` and ``REPAIR_ZEROED``, and the run count, saturating at 65,535, is in word 5 of the frame header.

FFT
~~~

All three transforms (range, Doppler, angle) use the same radix-2^2 decimation-in-frequency algorithm on 16-bit complex data, with a scaling bit per butterfly stage. Twiddles come from one table of 1024 entries, ``W[t] = (floor(16384 * cos(2 pi t / 1024) + 0.5), floor(-16384 * sin(2 pi t / 1024) + 0.5))``, so 16384 is one. The algorithm, for ``2^nlog2`` points and scaling bits ``scale[0..nlog2-1]``, in Python:

.. code-block:: python

   def bfly(a, b, s):          # returns (a + b, a - b), each round(., s) then sat16
       ...

   def fft(x, nlog2, scale):
       n = 1 << nlog2
       stage, m = 0, n
       while m >= 4:
           q = m // 4
           for base in range(0, n, m):
               for i in range(m // 2):                                  # BF2I
                   j = base + i
                   x[j], x[j + m // 2] = bfly(x[j], x[j + m // 2], scale[stage])
               for h in (0, 1):                                         # BF2II
                   for i in range(q):
                       j = base + h * (m // 2) + i
                       b = x[j + q] if h == 0 else (x[j + q].q, -x[j + q].i)   # times -j
                       x[j], x[j + q] = bfly(x[j], b, scale[stage + 1])
               if m > 4:                                                # twiddles
                   for k in range(4):
                       e = (0, 2, 1, 3)[k]
                       for i in range(q):
                           x[base + k * q + i] = cmul(x[base + k * q + i], W[i * e * (1024 // m)], 14)
           stage, m = stage + 2, m // 4
       if m == 2:                                                       # trailing radix-2
           for base in range(0, n, 2):
               x[base], x[base + 1] = bfly(x[base], x[base + 1], scale[stage])
       return x                     # x[p] holds bin bitrev(p, nlog2)

``bfly`` computes the sum and difference exactly, rounds each component by one bit when its scaling bit is 1, and then saturates to 16 bits. The ``-j`` product is exact. Quarter ``k`` of a block is multiplied by the twiddle exponent ``i * e`` with ``e`` = 0, 2, 1, 3 for quarters 0 to 3. A clip in a butterfly or a twiddle product sets the transform's overflow flag.

Range FFT
~~~~~~~~~

Each channel's ``z[0..N-1]`` is transformed with ``fft(z, n_log2, range_scale)``, bit ``i`` of ``range_scale`` being stage ``i``. Bin ``k`` (natural order) of chirp ``c`` and receive channel ``x`` is written to the cube at plane ``k``. Clips set ``range_overflow``.

Doppler and power
~~~~~~~~~~~~~~~~~

For plane ``r`` and virtual channel ``v``, ``u[l] = sat16(round(cube[r][l][v] * wd[l], 15))`` per component with ``wd`` the 16-bit unsigned Doppler window from the selected bank, and ``U = fft(u, l_log2, doppler_scale)``. Bin ``d`` of ``U`` replaces loop ``d`` of the plane. Clips set ``doppler_overflow``.

With ``tdm_en`` at 1 the Doppler output of every virtual channel ``v`` of transmit slot ``m = v / NUM_RX`` is corrected for the target motion between slot 0 and slot ``m``. With the signed bin ``ds = d`` for ``d < L/2`` and ``d - L`` otherwise, the phase index is ``ph = (tdm_step * m * ds) mod 2^16`` and the table index ``t = ((ph + 32) >> 6) mod 1024``. The corrected bin is ``U'_v[d] = cmul(U_v[d], W[t], 14)`` with ``W`` the twiddle table of the FFT, and a clip sets ``doppler_overflow``. ``tdm_step`` is the phase in 1/65536 of a turn per transmit slot and Doppler bin. Software sets it to ``round(65536 / (NUM_TX * L))``, which removes ``exp(j 2 pi m ds / (NUM_TX L))``. Slot 0 passes unchanged, because ``W[0]`` is exactly one. With ``tdm_en`` at 0, ``U' = U``. ``U'`` replaces the plane and gives the power.

The power of cell ``(r, d)`` is ``min((sum over v of U'_v[d].i^2 + U'_v[d].q^2) >> power_shift, 2^32 - 1)``, with the sum exact. The cap at ``2^32 - 1`` sets no flag, and neither does the cap of the CFAR noise estimate.

In a DDM frame the transform runs per receive channel. For plane ``r`` and channel ``x``, ``u[c] = sat16(round(cube[r][c][x] * wd[c], 15))`` per component and ``U_x = fft(u, l_log2, doppler_scale)``. No TDM-MIMO correction is applied, whatever ``tdm_en`` says. Bin ``b = m * F + j`` of ``U_x`` is written to row ``j * M + m`` of the plane (see DRAM layout), and clips set ``doppler_overflow``. The power of fold cell ``(r, j)`` is

``P[r][j] = min((sum over m < M, x < NUM_RX of U_x[m * F + j].i^2 + U_x[m * F + j].q^2) >> power_shift, 2^32 - 1)``

with the sum exact (it fits 40 bits), so the shift and the cap are applied once, after the fold.

In a VD frame every virtual channel gets two transforms of ``L/2`` points, one over the rows of profile A and one over those of profile B. For plane ``r``, virtual channel ``v`` and ``j = 0..L/2-1``, per component,

``uA[j] = sat16(round(cube[r][2j][v] * wd[j], 15))`` and ``uB[j] = sat16(round(cube[r][2j+1][v] * wd[j], 15))``

with ``wd`` the first ``L/2`` entries of the selected Doppler window bank, which software loads with an ``L/2``-point window for a VD frame, and ``A_v = fft(uA, l_log2 - 1, doppler_scale)`` and ``B_v = fft(uB, l_log2 - 1, doppler_scale)``. Both transforms use bits 0 to ``l_log2 - 2`` of ``doppler_scale``, and the bits from ``l_log2 - 1`` up are ignored. Bin ``d`` of ``A_v`` replaces row ``2d`` and bin ``d`` of ``B_v`` replaces row ``2d + 1`` of the plane, ``d`` in natural order, and clips set ``doppler_overflow``. No TDM-MIMO correction is applied, whatever ``tdm_en`` says, because the angle engine applies it with the unwrapped bin. The power of cell ``(r, d)``, ``d = 0..L/2-1``, is

``P[r][d] = min((sum over v of A_v[d].i^2 + A_v[d].q^2 + B_v[d].i^2 + B_v[d].q^2) >> power_shift, 2^32 - 1)``

with the sum over both profiles and every virtual channel exact. It is below ``2 * NUM_VCH * 2^31`` and fits 40 bits, and the shift and the cap are applied once, after the sum.

CFAR
~~~~

CFAR decides every cell ``(r, d)`` of the power map, with ``P[r][d]`` the power of the cell and ``p = P[r][d]``. Three tests can be enabled in the profile. A cell is a detection when every enabled test passes, so with none enabled every cell is a detection.

The Doppler test (``cfar_doppler_en``) forms the sums of ``cfar_td`` training cells on each side beyond ``cfar_gd`` guard cells, wrapping around the row:
``SL = sum over i = 1..cfar_td of P[r][(d - cfar_gd - i) mod L]`` and ``SR = sum over i = 1..cfar_td of P[r][(d + cfar_gd + i) mod L]``.
The estimate is ``S = SL + SR`` in CA mode, ``S = 2 * max(SL, SR)`` in GO mode and ``S = 2 * min(SL, SR)`` in SO mode, so one ``cfar_alpha_d`` means the same in all three. The threshold is ``TD = (cfar_alpha_d * S) >> 8`` and the test passes when ``p > TD``.

The range test (``cfar_range_en``) is ordered-statistic over the same Doppler bin. The leading side is the ``cfar_tr`` cells ``P[r - cfar_gr - i][d]`` and the trailing side the ``cfar_tr`` cells ``P[r + cfar_gr + i][d]``, ``i = 1..cfar_tr``. A side is used only when all its rows lie in ``0..N-1``. With both sides used the training set has ``2 * cfar_tr`` cells and the rank is ``k = cfar_os_k``. Near a range edge one side is dropped, the set is the other side's ``cfar_tr`` cells and the rank is ``(cfar_os_k + 1) >> 1``. The profile check guarantees that at least one side is always used. ``X`` is the ``k``-th smallest value of the set (``k = 1`` is the minimum, equal values each take a rank), the threshold is ``TR = (cfar_alpha_r * X) >> 8`` and the test passes when ``p > TR``.

The local-peak test (``cfar_peak_en``) compares ``p`` with the eight neighbours ``P[r + a][(d + b) mod L]``, ``a`` and ``b`` in -1, 0, 1 and not both 0. A neighbour row outside ``0..N-1`` is ignored. A neighbour comes earlier when its row is smaller, or its row is ``r`` and its Doppler index (after the wrap) is smaller than ``d``. The test passes when ``p`` is greater than every earlier neighbour and not less than every later one, so of two equal neighbouring cells only the earlier one can pass.

The noise estimate carried by a detection is ``min(TD, 2^32 - 1)`` with only the Doppler test enabled, ``min(TR, 2^32 - 1)`` with only the range test, ``min(max(TD, TR), 2^32 - 1)`` with both, and 0 with neither. The local-peak test does not change it. The caps set no flag.

In a DDM frame a row has the ``F`` cells ``P[r][j]``, ``j = 0..F-1`` (8 to 64), and the tests above apply with ``j`` in place of ``d`` and every Doppler wrap, in the training sums and in the local-peak neighbours, taken mod ``F`` instead of mod ``L``. The range test and the noise estimate are unchanged.

In a VD frame a row has the ``L/2`` cells ``P[r][d]``, ``d = 0..L/2-1`` (32 to 128), and every Doppler wrap is taken mod ``L/2``, in the training sums and in the local-peak neighbours. The range test and the noise estimate are unchanged, and a detection is ``(r, d)`` with ``d < L/2``.

Detections leave CFAR in range-then-Doppler order (``r`` ascending, then ``d`` ascending, or ``j`` in a DDM frame). The detection list keeps the first ``LIST_DEPTH`` detections of each frame and counts the rest. The count saturates at 65,535 and goes into word 3 of the frame header. A frame with at least one dropped detection has ``list_overflow`` set in word 4 of its header and in ``ERR_STATUS``.

Angle
~~~~~

For each kept detection ``(r, d)`` in list order, the snapshot ``s[v]``, ``v = 0..NUM_VCH-1``, is the Doppler cube sample at ``(r, d, v)``. The grid is 16 rows (elevation ``e``) by 64 columns (azimuth ``a``) and starts at zero. For ``v`` ascending, when channel map entry ``v`` is valid, the grid cell ``(e, a)`` of the entry becomes ``cmul(s[v], cal[v], 14)``. A later channel overwrites an earlier one on the same cell, so the highest channel wins.

Each row is transformed with ``fft(row, 6, az_scale)`` and reordered to natural order, then each column of the result with ``fft(column, 4, el_scale)``, giving ``X[ke][ka]`` in natural order. Clips in calibration or the transforms set ``angle_overflow`` and record flag bit 26. A calibration clip on a valid channel counts even when a higher channel later overwrites its cell. The spectrum is ``Q[ke][ka] = X.i^2 + X.q^2`` (unsigned 32 bits).

Cell ``(ke, ka)`` has scan index ``64 * ke + ka``. Its eight neighbours are taken with wrap in both axes. It is a local maximum when its ``Q`` is greater than that of every neighbour with a smaller scan index and not less than that of every neighbour with a larger one. The first peak is the local maximum with the largest ``Q``, the lowest scan index winning a tie. The second peak is the next local maximum by the same order, and is reported only if ``Q2 > (Q1 >> peak_ratio_shift)``.

Each peak is refined in each axis from the spectrum values ``A = Q`` of the neighbour before, ``B = Q`` of the peak and ``C = Q`` of the neighbour after along that axis, with wrap. ``D = 2B - A - C``. The offset is 0 when ``D`` is 0, and otherwise ``sign(C - A) * floor(128 * |C - A| / D)``, which lies in [-128, 128]. The reported azimuth is ``sa * 256 + offset`` with ``sa = ka`` for ``ka < 32`` and ``ka - 64`` otherwise, and the elevation ``se * 256 + offset`` with ``se = ke`` for ``ke < 8`` and ``ke - 16`` otherwise.

In a DDM frame a detection is ``(r, j)``. Its snapshot is the ``M * NUM_RX`` contiguous samples of fold cell ``j``, at ``CUBE_BASE[s] + r * P + j * M * NUM_RX * 4`` (``r * Pc + j * M * NUM_RX * 2`` compressed), and ``s[m][x]`` is the sample of row ``j * M + m``, channel ``x``. The band decision comes first:

- ``B_m = sum over x of s[m][x].i^2 + s[m][x].q^2`` for ``m = 0..M-1``, exact (36 bits unsigned).
- ``E`` is the set of empty bands of the profile (``ddm_empty_bands``).
- ``S_q = sum over e in E of B_((e + q) mod M)`` for ``q = 0..M-1``, exact (40 bits).
- ``q*`` is the smallest ``q`` with the minimum ``S_q``. ``S1 = S_(q*)`` and ``S2`` is the minimum of ``S_q`` over ``q != q*``.
- The ambiguity flag is ``(S2 >> ddm_ambig_shift) <= S1``.

The grid is then built as in TDM, for ``v`` ascending from 0 to ``NUM_VCH - 1`` with ``k = v / NUM_RX`` and ``x = v mod NUM_RX``:

- When ``tx_enable[k]`` is 0, channel ``v`` is skipped. It writes no grid cell, leaves the valid bit of its cell as it is and counts no calibration clip.
- Otherwise the TDM rule applies to the sample ``s[(q* + tx_band[k]) mod M][x]``, with channel map entry ``v`` and calibration ``cal[v]``, and the highest channel still wins a shared cell.

Transforms, peaks, interpolation and SNR are those of TDM, with ``p`` the folded power of the cell and the noise estimate CFAR gave the detection. The record's Doppler bin is ``j + q* * F``, in 0 to ``L - 1`` and read as a signed bin over ``L`` as in TDM, and record bit 27 carries the ambiguity flag.

In a VD frame a detection is ``(r, d)`` with ``d < L/2``. Its snapshot is the ``2 * NUM_VCH`` contiguous samples of rows ``2d`` and ``2d + 1`` of plane ``r``, at ``r * P + 2d * NUM_VCH * 4`` from the base of the frame's cube (``r * Pc + 2d * NUM_VCH * 2`` compressed). ``a[v]`` is channel ``v`` of row ``2d`` (profile A) and ``b[v]`` channel ``v`` of row ``2d + 1`` (profile B). The wrap count is decided first, with ``s`` the transmit slot (0 to ``NUM_TX - 1``) and ``K = vd_k_count``:

- ``C_s`` is the cross product of slot ``s``, ``conj(a[v]) * b[v]`` summed over ``v = s * NUM_RX + x`` for ``x = 0..NUM_RX-1``: ``C_s.i = sum of a[v].i * b[v].i + a[v].q * b[v].q`` and ``C_s.q = sum of a[v].i * b[v].q - a[v].q * b[v].i``, exact (``33 + log2(NUM_RX)`` bits signed, 37 in the default build).
- ``e`` is the smallest value in 0 to 19 for which ``round(c, e)`` lies in ``[-2^17, 2^17 - 1]`` for all ``2 * NUM_TX`` components ``c`` of ``C_0`` to ``C_(NUM_TX-1)``, and ``C'_s = (round(C_s.i, e), round(C_s.q, e))``. ``round`` is the convergent rounding of Samples and conventions, so a component exactly halfway between two multiples of ``2^e`` goes to the even one. Every component fits at ``e = 19``, so none is clipped.
- With ``ds = d`` for ``d < L/4`` and ``d - L/2`` otherwise, hypothesis ``k``, for ``k = vd_k_lo`` to ``vd_k_lo + K - 1``, is the unwrapped bin ``u_k = ds + k * L/2``.
- The predicted phase of slot ``s`` under hypothesis ``k`` is ``ph = ((vd_delay + s * vd_delay_step) * u_k) mod 2^32``, exact. It depends on the rates only modulo ``2^32``. Its table index is ``idx = ((ph + 2^21) >> 22) mod 1024``.
- The score is ``S_k = sum over s of (C'_s.i * W[idx].i - C'_s.q * W[idx].q)``, with ``W`` the twiddle table of the FFT section (``e^(-j 2 pi t / 1024)`` in units of 16384, ``W[0] = (16384, 0)``), the table of the forward transforms and the TDM-MIMO correction, and ``idx`` that of slot ``s`` under ``k``. This is the real part of ``C'_s`` turned back by the predicted phase. It is exact and fits 37 bits signed. A target of positive ``u`` advances in phase with time and lies at a positive bin of the forward transform, its ``C_s`` lies at ``+u * Delta_s / (T_pair * L/2)`` turn, and ``W[idx]`` turns it back onto the real axis, so its own ``k`` scores best.
- ``k*`` is the lowest ``k`` with the largest ``S_k``, and ``S1 = S_k*``. With ``K >= 2``, ``S2`` is the largest ``S_k`` over ``k != k*``, so a tie makes it equal to ``S1``. The ambiguity flag is set when ``S1 <= 0`` or ``S1 - S2 <= S1 >> vd_ambig_shift``. With ``K = 1`` it is set when ``S1 <= 0``.

The grid is then built as in TDM from the A half, with each channel turned back by its slot's motion at ``u_k*`` ahead of its calibration. For ``v`` ascending, with ``s = v / NUM_RX``, ``ph_s = (s * vd_slot_step * u_k*) mod 2^32`` and ``idx_s = ((ph_s + 2^21) >> 22) mod 1024``, a channel whose map entry is valid writes ``cmul(cmul(a[v], W[idx_s], 14), cal[v], 14)`` into its cell. This is the TDM-MIMO correction of the Doppler engine with ``u_k*`` in place of the aliased bin, and slot 0 passes unchanged because ``W[0]`` is exactly one. A clip in the rotation of a valid channel sets ``angle_overflow`` and record bit 26 as a calibration clip does, even when a higher channel later overwrites its cell. TDM and DDM samples are not rotated. The B half serves only the decision. Transforms, peaks, interpolation and SNR are those of TDM, with ``p`` the power of the cell summed over both profiles and the noise estimate CFAR gave the detection. The record carries ``d`` as its Doppler bin, ``k*`` in word 0 bits [15:10] and the ambiguity flag in bit 27 (see DRAM layout).

Gather reads the snapshots of later VD detections while earlier ones still land, for up to four detections at a time and within the angle engine's eight read tags, and the records still leave in list order. A detection's records are written after its decision, rotation, transforms and peaks. The frame's end reaches the point-cloud writer only after the frame's last record and after the data of its last snapshot read has returned, so the header is written after every record of the frame, as in TDM, also when the frame's last detection comes directly before its end. A VD frame with no detection gets a header and no record.

SNR
~~~

``lg(x)`` is 0 for ``x = 0`` and otherwise ``16 * b + (((x << (31 - b)) >> 27) & 15)``, with ``x`` a 32-bit unsigned value, the shift left kept to 32 bits, and ``b`` the index of its highest set bit. The SNR of a detection is ``max(0, lg(p) - lg(noise))``. Both records of one detection carry the same range, Doppler bin, SNR and power.

Cube compression
----------------

With the profile bit ``compress`` set, a frame's cube is kept in DRAM in block floating point, at half the bytes of a raw cube. Every cube access of that frame carries compressed blocks: the cube writer's bursts, the Doppler engine's plane reads and write-back, and the angle engine's snapshot reads. Samples inside the block are raw everywhere else, and the power map, CFAR, the detection list and the point cloud do not change. The bit is taken with the rest of the profile at the frame start, so compressed and raw frames may follow each other and overlap in the two slots. With the bit clear, nothing in this section applies.

Block format
~~~~~~~~~~~~

A block is 16 consecutive virtual channels ``16k`` to ``16k + 15`` of one loop (or Doppler bin) of one plane, 32 components in all. Component ``2j`` is I and component ``2j + 1`` is Q of channel ``16k + j``. The block is one 32-byte word, one AXI beat:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - [3:0]
     - exponent ``e``, 0 to 9
   * - [10 + 7i : 4 + 7i], ``i`` = 0 to 31
     - mantissa of component ``i``, 7-bit two's complement
   * - [255:228]
     - reserved, written as zero and ignored on read

The encoder takes the 32 components ``x[i]`` and chooses ``e`` as the smallest value in 0 to 9 for which every ``round(x[i], e)`` lies in [-64, 63]. Mantissa ``i`` is ``round(x[i], e)``. When no exponent up to 9 fits, ``e`` is 9 and mantissa ``i`` is ``min(round(x[i], 9), 63)``. Only 32,512 to 32,767 rounds to 64 at ``e = 9``, and each such clip sets the overflow flag of the stage that encodes (``range_overflow`` in the cube writer, ``doppler_overflow`` in the Doppler engine). A block of zeros has ``e = 0``.

The decoder returns ``m[i] * 2^e`` for each mantissa, which always fits 16 bits. An exponent of 10 to 15 cannot come from the encoder. The decoder then uses ``e = 9`` and sets ``cube_format`` for the frame it reads.

Compressed cube
~~~~~~~~~~~~~~~

A compressed plane is ``Pc = L * NUM_VCH * 2`` bytes, and plane ``r`` starts at ``CUBE_BASE[s] + r * Pc``. Row ``l`` (loop, or Doppler bin after the Doppler engine) holds ``NUM_VCH / 16`` blocks, and block ``k`` of row ``l`` is at ``(l * NUM_VCH / 16 + k) * 32`` inside the plane. A compressed frame needs ``N * L * NUM_VCH * 2 <= CUBE_SIZE`` instead of the raw size for its grant.

The chain of a compressed frame is that of a raw frame with a codec at each DRAM crossing:

- The cube writer encodes the range FFT outputs of every block. The Doppler input is ``cube[r][l][v]`` decoded from the written cube.
- The Doppler engine encodes ``U'`` per block and writes it back in place. The power map is computed from ``U'`` before encoding, exactly as for a raw frame.
- The angle snapshot ``s[v]`` is decoded from the written Doppler cube, at ``CUBE_BASE[s] + r * Pc + d * NUM_VCH * 2``, ``NUM_VCH * 2`` bytes.

Cube writes of a compressed frame are 8-beat bursts of 256 bytes, one per range bin and tile, at ``CUBE_BASE[s] + r * Pc + t * 256``, where tile ``t`` is now ``128 / NUM_RX`` chirps (eight blocks). Doppler plane reads and write-back bursts are 16 beats at 512-byte steps over the contiguous compressed plane. ``Pc`` is a multiple of 512 bytes and a frame has a whole number of compressed tiles for every build and ``L``.

In a DDM frame ``Pc = L * NUM_RX * 2``, and block ``k`` of a plane holds the 16 samples that a raw plane keeps at offsets ``(16k + i) * 4``, ``i = 0..15``, in the same memory order (chirp order before the Doppler engine, fold-major after it), component ``2i`` being I of sample ``i``. A block spans ``16 / NUM_RX`` rows. The snapshot of a fold cell is ``M * NUM_RX / 16`` whole blocks. A compressed plane can be smaller than 512 bytes (256 bytes at ``NUM_RX = 4`` and ``L = 32``), but a run of eight planes is always a multiple of 512 bytes.

Block staging
~~~~~~~~~~~~~

The range FFT delivers a block's 16 channels one channel pair at a time over ``16 / NUM_RX`` chirps. The cube writer keeps the first seven pairs of every block in a block staging memory until the eighth pair arrives, and encodes each range bin's block as its eighth pair passes. The staging memory belongs to ECC memory 1 with the tile buffers, so ``ECC_INJECT.MEMORY`` 1, the counts of ``ECC_CORRECTED[1]`` and ``ECC_UNCORRECTED[1]`` and ``ECC_ERR_ADDR[1]`` cover it (see ECC).

A compressed frame that is aborted discards its staged pairs and writes nothing more, like its tiles.

One-bin dynamic range
~~~~~~~~~~~~~~~~~~~~~

The 16 channels of a block share one exponent, so a weak target in the same range bin as a strong one is quantized with the strong target's exponent and carries its quantization noise through the Doppler transform. The cost of the mode is its one-bin dynamic range: the largest power ratio of two targets in one range bin, in different Doppler bins, at which both are still detected. We state it against the same figure for raw frames.

We measured it with the reference model on a strong target at -6.23 dBFS in range bin 60.3 and Doppler bin 5.4, and a weaker one in the same range bin at Doppler bin -9.2 and another azimuth. Noise is 1 LSB rms per component at the ADC. Windows (Hann), calibration, channel map and CFAR (CA in Doppler, ``cfar_gd`` = 2, ``cfar_td`` = 4, ``cfar_alpha_d`` = 320) are those of the top-level testbench. The scaling is ``range_scale`` 0x3F and ``doppler_scale`` 0xF at ``N = 128``, and 0x1FF and 0x7F at ``N = 512``, with ``power_shift`` 4. The weaker target is stepped in 1 dB steps, one frame a step with one noise draw for all steps, and it counts as detected when a detection lies within one range bin and one Doppler bin of its cell.

.. list-table::
   :header-rows: 1

   * - mode
     - size
     - one-bin dynamic range
     - make target
   * - compressed
     - ``N = 128``, ``L = 32``
     - 46 dB
     - ``make dynamic_range``
   * - raw
     - ``N = 128``, ``L = 32``
     - 61 dB
     - ``make dynamic_range``
   * - compressed
     - ``N = 512``, ``L = 128``
     - 51 dB
     - ``make dynamic_range``
   * - raw
     - ``N = 512``, ``L = 128``
     - 64 dB
     - ``make dynamic_range``

Compression costs 15 dB at ``N = 128`` and 13 dB at the full profile. Detection was monotonic in the ratio over the sweep (20 to 100 dB at ``N = 128``, 30 to 80 dB at ``N = 512``): both targets were found at every ratio up to the figure and the weaker one at none above it. ``make test`` checks the RTL on a compressed pair 42 dB apart at ``N = 128``, which detects both targets in both frames, bit-true against the model.

Doppler-division MIMO
---------------------

With ``mimo`` set (``mode`` in profile word 0x134, register ``MIMO``), a frame is Doppler-division MIMO (DDM). Every enabled transmitter is on in every chirp, and the transmitters are told apart in Doppler. The Doppler spectrum of ``L`` bins is divided into ``M = 2^ddm_bands`` bands of ``F = L / M`` bins, and transmitter ``k`` is given band ``tx_band[k]`` (registers ``DDM_BAND0`` and ``DDM_BAND1``, profile words 0x138 and 0x13C). Bands that no enabled transmitter uses stay empty, and their position in a detection's fold cell gives its coarse Doppler. The mode is taken with the rest of the profile at the frame start, so TDM and DDM frames may follow each other and overlap in the two slots, with or without ``compress``. With ``mimo`` clear nothing in this section applies.

The transceivers must drive a DDM frame as follows:

- every enabled transmitter ``k`` is on in every chirp, with an extra phase of ``2 pi tx_band[k] c / M`` on chirp ``c``, counted from 0 at the frame marker;
- disabled transmitters are silent;
- every chirp carries transmit slot 0 in TUSER, and the chirp period is that of the profile, one chirp per loop.

A target at Doppler bin ``d = q * F + j`` then puts transmitter ``k``'s copy at bin ``(d + tx_band[k] * F) mod L``, which is fold cell ``j`` of band ``(q + tx_band[k]) mod M``. An empty band ``e`` appears at band ``(e + q) mod M``, so the sum ``S_q`` of the Angle section holds only noise at the true ``q``, and ``q*`` is that shift. The rotation rule of the profile check makes the true shift the only one whose empty bands are all free of the target.

Example
~~~~~~~

``M = 16`` and transmitters 0 to 11 are enabled on bands 0 to 11, so bands 12 to 15 are empty. A single target at ``d = 90`` in a frame of ``L = 256`` gives:

.. list-table::
   :header-rows: 1

   * - quantity
     - value
   * - fold size ``F``
     - 16
   * - fold cell ``j`` and shift ``q``
     - 10 and 5 (90 = 5 x 16 + 10)
   * - bands occupied in fold cell 10
     - 5 to 15 (transmitters 0 to 10) and 0 (transmitter 11)
   * - bands holding noise only
     - 1 to 4, the empty bands 12 to 15 shifted by 5
   * - ``S_5``
     - ``B_1 + B_2 + B_3 + B_4``, the smallest sum, so ``q* = 5``
   * - ``S_q`` for ``q != 5``
     - each includes at least one occupied band
   * - channels of transmitter ``k``
     - band ``(5 + k) mod 16``
   * - record Doppler bin
     - 10 + 5 x 16 = 90, velocity index 90

The ambiguity flag is 0 when ``S2 >> ddm_ambig_shift`` exceeds ``S_5``, the noise of bands 1 to 4.

Limits
~~~~~~

CFAR makes one detection per fold cell, and the decision assumes one target in it:

- Two targets in one range bin whose Doppler bins differ by a multiple of ``F`` share a fold cell. Their bands overlap, and the decision can be wrong, with the record's Doppler and every channel taken from the wrong bands. The cell gives one detection for both targets. With targets at ``d = 90`` and ``d = 26`` (``q`` = 5 and 1) of similar power, all 16 bands carry signal and no shift leaves the empty bands free.
- A weak target can be decided wrongly by noise in the bands it occupies.

The ambiguity flag marks many of these cases, because the two smallest sums are then close. It does not mark every one of them. A band table whose empty-band mask repeats under rotation would make the decision wrong for most targets (empty bands 3, 7, 11 and 15 at ``M = 16`` give equal sums at four shifts), and the profile check refuses it.

Velocity disambiguation
-----------------------

With ``vd`` set (profile word 0x140, see Profile words below), a frame is a velocity-disambiguation (VD) frame. Its loops alternate between two chirp profiles, A on even loops and B on odd loops, which share the ramp and differ only in idle time. Each profile gives an ``L/2``-point Doppler spectrum over the loop-pair period ``T_pair = NUM_TX * (T_A + T_B)``, so a target of unwrapped velocity index ``u`` lies at bin ``d = u mod L/2`` in both. The phase between the two profiles tells the wrap count ``k`` of ``u = ds + k * L/2``, with ``ds`` the bin read as signed over ``L/2``. The angle engine decides it per detection from a window of hypotheses and then applies the TDM-MIMO correction with the unwrapped bin (see Angle). In every other respect a VD frame is a TDM frame of ``L`` loops. The mode is taken with the rest of the profile at the frame start, so TDM, DDM and VD frames may follow each other and overlap in the two slots, with or without ``compress``. With ``vd`` clear nothing in this section applies.

The transceivers must drive a VD frame as follows:

- loop ``l``, counted from 0 at the frame marker, is profile A for even ``l`` and profile B for odd ``l``, so a frame has ``L/2`` loops of each;
- every loop has ``NUM_TX`` chirps carrying transmit slots 0 to ``NUM_TX - 1`` in TUSER, with the frame marker on the first chirp, exactly as in a TDM frame of ``L`` loops;
- every chirp is its idle time followed by its ramp. A and B chirps have the same slope, ADC start within the ramp and ``N`` samples and differ only in idle time, so an A chirp lasts ``T_A`` and a B chirp ``T_B``.

Because the idle time comes first, the first ADC sample of a chirp follows the first sample of the chirp before it by the period of the later chirp. Every delay of VD is defined between first ADC samples:

- The first sample of slot ``s`` of an A loop comes ``s * T_A`` after that of slot 0 of the same loop. ``T_A`` is the A slot step.
- Between slot ``s`` of A loop ``2j`` and slot ``s`` of B loop ``2j + 1``, A slots ``s + 1`` to ``NUM_TX - 1`` and B slots 0 to ``s`` begin, so the delay is ``Delta_s = NUM_TX * T_A + (s + 1) * (T_B - T_A)``.
- Loops ``2j`` and ``2j + 2`` are ``T_pair`` apart.

The phase of a target at velocity index ``u`` advances by ``u / (T_pair * L/2)`` turn per unit of time. At the target's bin, the B sample of slot ``s`` therefore leads the A sample by ``u * Delta_s / (T_pair * L/2)`` turn, and slot ``s`` of an A loop leads slot 0 by ``u * s * T_A / (T_pair * L/2)`` turn. Software writes these as three rates in ``2^-32`` turn per unwrapped bin, each rounded to the nearest integer and held as a 32-bit two's complement value:

.. list-table::
   :header-rows: 1

   * - field
     - rate
   * - ``vd_delay``
     - ``2^32 * Delta_0 / (T_pair * L/2)``
   * - ``vd_delay_step``
     - ``2^32 * (T_B - T_A) / (T_pair * L/2)``, the change of the rate from one slot to the next
   * - ``vd_slot_step``
     - ``2^32 * T_A / (T_pair * L/2)``

The block holds no chirp time, so a transceiver that times its chirps differently needs other rates and nothing else. The rounding of a rate is at most ``2^-33`` turn per bin, which keeps the phase of slot 11 within ``3e-6`` turn at the largest ``|u|`` of any legal window (2,112). The chirp-buffer limits (``T >= F`` and the skew limit) hold with ``T`` the shorter of ``T_A`` and ``T_B``.

Some rates make two hypotheses of the window look alike. With ``rate_s = (vd_delay + s * vd_delay_step) mod 2^32`` and ``step_s = (rate_s << (l_log2 - 1)) mod 2^32``, the change of the predicted phase of slot ``s`` from one wrap to the next, the predictions of ``k`` and ``k + j`` differ on slot ``s`` by ``(j * step_s) mod 2^32``. A clean target with equal slot powers then scores hypothesis ``k + j`` at

``rho_j = (1/NUM_TX) * sum over s of cos(2 pi * ((j * step_s) mod 2^32) / 2^32)``

of its own score. Software must keep ``rho_j < 1 - 2^-vd_ambig_shift`` for every ``j`` from 1 to ``vd_k_count - 1``. The profile check does not test this rule. It refuses only ``vd_delay_step = 0``, which ``T_A = T_B`` gives and which makes ``rho_2`` equal to 1. Limits gives the outcome of rates that break the rule.

Profile words
~~~~~~~~~~~~~

The VD fields take four new profile words, next to the DDM words. They are staged and committed with the rest of the profile, the committed copies read at offset 0x80 (0x1C0 to 0x1CC), and every field resets to 0, so a profile that never writes them is not VD. They join the register map, its profile register table and the register header when control takes them. Release 1.2 does not decode them, and an access to their addresses is refused as an access to an unmapped address.

.. list-table:: VD profile words (staging offsets)
   :header-rows: 1

   * - offset
     - bits
     - field
     - meaning
   * - 0x140
     - [0]
     - ``vd``
     - 1 for a VD frame
   * - 0x140
     - [12:8]
     - ``vd_k_lo``
     - lowest wrap count ``k_lo`` of the window, two's complement, -16 to 15
   * - 0x140
     - [21:16]
     - ``vd_k_count``
     - number ``K`` of wrap counts in the window, 1 to 32
   * - 0x140
     - [28:24]
     - ``vd_ambig_shift``
     - shift ``t`` of the ambiguity gap test
   * - 0x144
     - [31:0]
     - ``vd_delay``
     - rate of slot 0, ``2^-32`` turn per unwrapped bin, two's complement
   * - 0x148
     - [31:0]
     - ``vd_delay_step``
     - change of that rate per slot, same format
   * - 0x14C
     - [31:0]
     - ``vd_slot_step``
     - A slot step rate of the TDM-MIMO correction, same format

The window holds the wrap counts ``k_lo`` to ``k_lo + K - 1``, and the profile check keeps it within -16 to 15 (see Profile and frame sequencing). The other bits of the four words are reserved.

Example
~~~~~~~

The VD profile of the default build is ``N = 512`` and ``L = 128``, with 64 A loops of twelve 20 us chirps and 64 B loops of twelve 30 us chirps in a 50 ms frame, the window ``k = -16`` to 15 and ``vd_ambig_shift = 3``. ``T_pair`` is 600 us, one bin is 1 / (600 us x 64) = 26.04 Hz or 0.0507 m/s at 77 GHz, and one wrap is 64 bins or 3.24 m/s. The window covers ``u`` from -1,056 to 991 (-53.5 to +50.2 m/s). A single target at ``u = 890`` (45.1 m/s) gives:

.. list-table::
   :header-rows: 1

   * - quantity
     - value
   * - profile word 0x140
     - 0x03201001 (``vd`` 1, ``vd_k_lo`` -16, ``vd_k_count`` 32, ``vd_ambig_shift`` 3)
   * - ``Delta_s``
     - 240 + 10 (``s`` + 1) us, 250 to 360 us
   * - ``vd_delay``
     - 27,962,027 (0x01AAAAAB), 250 / 38,400 turn
   * - ``vd_delay_step``
     - 1,118,481 (0x00111111), 10 / 38,400 turn
   * - ``vd_slot_step``
     - 2,236,962 (0x00222222), 20 / 38,400 turn
   * - detection bin ``d`` and ``ds``
     - 58 (890 mod 64) and -6
   * - true wrap count
     - 14 (890 = -6 + 14 x 64)
   * - ``S_k`` as a fraction of ``S_14``, no noise, equal slot powers
     - 0.230 (``k`` = 10), -0.500 (11), 0.754 (12), -0.935 (13), 1 (14), -0.935 (15)
   * - ``k*``, ``S1`` and ``S2``
     - 14, ``S1 = S_14`` and ``S2 = S_12`` = 0.754 ``S1``
   * - ambiguity flag
     - ``S1 - S2`` = 0.246 ``S1``, above ``S1 >> 3``, so clear (with ``vd_ambig_shift = 2`` it would be set)
   * - record word 0
     - Doppler bin 58, bits [15:10] 0b001110 (14), bit 27 clear, so 0x003A38C8 for a single record in range bin 200
   * - software's velocity index
     - ``u = -6 + 14 x 64 = 890``

The phases per slot at ``k = 14`` (``u_14 = 890``) are below. The second column is the exact lead of the B sample, whose fraction ``ph`` gives in ``2^-32`` turn. The last three columns are the rotation of the A half, ``890 * s / 1920`` turn.

.. list-table::
   :header-rows: 1

   * - ``s``
     - ``Delta_s`` (us)
     - B lead (turn)
     - ``ph``
     - ``idx``
     - rotation (turn)
     - ``ph_s``
     - ``idx_s``
   * - 0
     - 250
     - 5.794
     - 0xCB55567E
     - 813
     - 0.000
     - 0x00000000
     - 0
   * - 1
     - 260
     - 6.026
     - 0x06AAAB98
     - 27
     - 0.464
     - 0x76AAAA34
     - 475
   * - 2
     - 270
     - 6.258
     - 0x420000B2
     - 264
     - 0.927
     - 0xED555468
     - 949
   * - 3
     - 280
     - 6.490
     - 0x7D5555CC
     - 501
     - 0.391
     - 0x63FFFE9C
     - 400
   * - 4
     - 290
     - 6.721
     - 0xB8AAAAE6
     - 739
     - 0.854
     - 0xDAAAA8D0
     - 875
   * - 5
     - 300
     - 6.953
     - 0xF4000000
     - 976
     - 0.318
     - 0x51555304
     - 325
   * - 6
     - 310
     - 7.185
     - 0x2F55551A
     - 189
     - 0.781
     - 0xC7FFFD38
     - 800
   * - 7
     - 320
     - 7.417
     - 0x6AAAAA34
     - 427
     - 0.245
     - 0x3EAAA76C
     - 251
   * - 8
     - 330
     - 7.648
     - 0xA5FFFF4E
     - 664
     - 0.708
     - 0xB55551A0
     - 725
   * - 9
     - 340
     - 7.880
     - 0xE1555468
     - 901
     - 0.172
     - 0x2BFFFBD4
     - 176
   * - 10
     - 350
     - 8.112
     - 0x1CAAA982
     - 115
     - 0.635
     - 0xA2AAA608
     - 651
   * - 11
     - 360
     - 8.344
     - 0x57FFFE9C
     - 352
     - 0.099
     - 0x1955503C
     - 101

The slot phases of a hypothesis one wrap away differ from these by ``Delta_s / T_pair = 5/12 + s/60`` turn. Hypothesis ``k* + j`` therefore scores ``(1/12) * sum over s of cos(2 pi j (5/12 + s/60))`` of ``S1`` for a clean target, which gives the fractions above. A target between bins raises ``S2`` to at most 0.758 of ``S1``, so with equal slot powers ``vd_ambig_shift = 3`` leaves every clean detection unflagged at this profile, while 2 would flag all of them.

Limits
~~~~~~

CFAR makes one detection per cell ``(r, d)``, and the decision assumes one target in it. The figures below are noise-free values of ``S_k`` at the VD profile with equal slot powers.

- Two targets in one cell with different wrap counts give one detection. Their cross products add, so ``k*`` follows the stronger target or neither, and the A half of both is rotated with ``u_k*``, which bends the angle of a target not at ``k*`` and can spoil the second peak. The table below gives the outcome for targets at ``k = 0`` and ``k = j`` whose cross terms cancel over the receive channels. With equal powers and no noise, hypotheses ``k`` and ``j - k`` score alike, so the ``k*`` of the table is the lower of such a pair, and the rounding of the bit-true decision (table index, shift ``e``) can give the other one instead. The flag is as the table states in either case. The flag marks most equal pairs but not all: an equal pair four wraps apart gives ``k* = 2``, neither target's count, with the flag clear.
- A target whose wrap count lies outside the window is reported with a wrong ``k`` inside it. A target at ``k = 16`` with the window -16 to 15 gives ``k* = 14`` at 0.754 of its own score, with ``S2`` at 0.31 of ``S1`` when the slot powers are equal and there is no noise, so the flag stays clear and the record is 128 bins (6.5 m/s) low. Software sizes the window to the speeds it expects.
- Rates that break the aliasing rule make two hypotheses look alike for every target. Where ``k`` and ``k + j`` predict the same table index on every slot their scores are equal, so ``k*`` is the lower one and the flag is set. ``T_B = 3 T_A`` (20 and 60 us chirps at ``L = 128``) does this for ``j = 24``: a target at ``u = 901`` (``k = 14``) and one at ``u = -635`` (``k = -10``) both give ``k* = -10`` with the flag set. Any ``rho_j`` of at least ``1 - 2^-vd_ambig_shift`` flags a clean target whose alias lies in the window, and below that noise moves a target to its alias more easily the closer ``rho_j`` is to 1.
- A weak target can be decided wrongly by noise. The flag marks many such cases, not all.
- ``C_s``, ``C'_s`` and ``S_k`` are exact and never clip. The shared shift ``e`` keeps only the bits of a weak slot above ``2^e``, and the table index rounds each predicted phase to 1/1024 turn. The rotation and the calibration clip as in TDM, with ``angle_overflow``.

.. list-table:: Two targets in one cell, at ``k = 0`` and ``k = j``
   :header-rows: 1

   * - ``j``
     - equal powers: ``k*``, flag
     - second target 6 dB down: ``k*``, flag
   * - 1
     - -2, set
     - 0, clear
   * - 2
     - 0, set
     - 0, clear
   * - 3
     - -2, set
     - 0, clear
   * - 4
     - 2, clear
     - 0, set
   * - 5
     - 0, set
     - 0, clear
   * - 6
     - 2, set
     - 0, clear

Register map
------------

Registers are 32 bits at word-aligned byte addresses. An access to an unmapped address, a write to a read-only register, a write with ``pstrb_i`` not ``4'hF``, and an access to a table bank that a FRONT or BACK slot selects are refused with ``PSLVERR`` and change nothing. Writes to reserved bits are ignored and reserved bits read 0. ``PREADY`` is low while the block is in reset. An access takes the setup cycle and one access cycle. A read anywhere in 0x4000 to 0x7FFF holds ``PREADY`` low for one extra cycle, also when it is refused (an index past the table's length, an address in no bank, or a locked bank). No other access takes the extra cycle, apart from a transfer that meets a reset (see Reset).

.. begin generated register map, Generated by scripts/gen_regs.py from scripts/sgr_registers.py. Do not edit.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x53520102
     - [7:0] ``MINOR`` (release minor number), [15:8] ``MAJOR`` (release major number), [31:16] ``BLOCK`` (block identifier 0x5352, the letters SR), reads release 1.2
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - [4:0] ``NUM_RX``, [11:8] ``RANGE_LOG2`` (log2(RANGE_MAX)), [19:16] ``LIST_LOG2`` (log2(LIST_DEPTH)), [27:24] ``NUM_TX``
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - [0] ``ENABLE``, [1] ``COMMIT`` (write 1 to commit the staging profile, reads 0)
   * - 0x00C
     - ``STATUS``
     - RO
     - 0x1
     - [0] ``IDLE``, [2:1] ``SLOT0`` (slot 0 state), [4:3] ``SLOT1`` (slot 1 state), [5] ``RING_FULL`` (ring writer waiting for free bytes), [6] ``INGRESS_BUSY`` (ingress has an open frame), slot states are 0 FREE, 1 FRONT and 2 BACK
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] ``FRAME_DONE``, [1] ``FRAME_DROPPED``, [2] ``ERROR``
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits as ``IRQ_STATUS``
   * - 0x018
     - ``ERR_STATUS``
     - W1C
     - 0
     - [11:0] error flags of any frame (layout of the header error word), [21:16] the other errors (see error status bits)
   * - 0x01C
     - ``FRAME_NUM``
     - RO
     - 0
     - [15:0], number of the last granted frame
   * - 0x020
     - ``FRAMES_DONE``
     - RO
     - 0
     - headers written
   * - 0x024
     - ``FRAMES_DROPPED``
     - RO
     - 0
     - frames refused
   * - 0x028
     - ``FRAMES_ABORTED``
     - RO
     - 0
     - frames aborted
   * - 0x02C
     - ``LAST_DONE``
     - RO
     - 0
     - [15:0], number of the last frame whose header was written
   * - 0x030
     - ``RING_WR_PTR``
     - RO
     - 0
     - [30:0] ``OFFSET``, [31] ``WRAP``
   * - 0x034
     - ``RING_RD_PTR``
     - RW
     - 0
     - same fields as ``RING_WR_PTR``
   * - 0x038
     - ``AXI_ERR_COUNT``
     - RO
     - 0
     - error responses
   * - 0x03C
     - ``AXI_ERR_INFO``
     - RO
     - 0
     - [1:0] ``RESP``, [4:2] ``CLIENT`` (block-wide client number), [5] ``WRITE``, each of the last error
   * - 0x040
     - ``AXI_ERR_ADDR_LO``
     - RO
     - 0
     - burst address of the last error, bits [31:0]
   * - 0x044
     - ``AXI_ERR_ADDR_HI``
     - RO
     - 0
     - [7:0], burst address of the last error, bits [39:32]
   * - 0x048
     - ``DROPPED_BEATS``
     - RO
     - 0
     - beats dropped outside a chirp
   * - 0x04C
     - ``EXCESS_CHIRPS``
     - RO
     - 0
     - chirp starts dropped after a port's last chirp of a frame, one per port
   * - 0x050
     - ``CUBE0_BASE_LO``
     - RW, idle only
     - 0
     - cube slot 0 base, bits [31:0]
   * - 0x054
     - ``CUBE0_BASE_HI``
     - RW, idle only
     - 0
     - [7:0], cube slot 0 base, bits [39:32]
   * - 0x058
     - ``CUBE1_BASE_LO``
     - RW, idle only
     - 0
     - cube slot 1 base, bits [31:0]
   * - 0x05C
     - ``CUBE1_BASE_HI``
     - RW, idle only
     - 0
     - [7:0], cube slot 1 base, bits [39:32]
   * - 0x060
     - ``CUBE_SIZE``
     - RW, idle only
     - 0
     - bytes of each cube region
   * - 0x064
     - ``POWER0_BASE_LO``
     - RW, idle only
     - 0
     - power map 0 base, bits [31:0]
   * - 0x068
     - ``POWER0_BASE_HI``
     - RW, idle only
     - 0
     - [7:0], power map 0 base, bits [39:32]
   * - 0x06C
     - ``POWER1_BASE_LO``
     - RW, idle only
     - 0
     - power map 1 base, bits [31:0]
   * - 0x070
     - ``POWER1_BASE_HI``
     - RW, idle only
     - 0
     - [7:0], power map 1 base, bits [39:32]
   * - 0x074
     - ``POWER_SIZE``
     - RW, idle only
     - 0
     - bytes of each power region
   * - 0x078
     - ``RING_BASE_LO``
     - RW, idle only
     - 0
     - ring base, bits [31:0]
   * - 0x07C
     - ``RING_BASE_HI``
     - RW, idle only
     - 0
     - [7:0], ring base, bits [39:32]
   * - 0x080
     - ``RING_SIZE``
     - RW, idle only
     - 0
     - ring bytes
   * - 0x084
     - ``MEM_STAT_CTRL``
     - RW
     - 0
     - [0] ``SNAPSHOT`` (copy every counter into its register, reads 0), [1] ``CLEAR`` (zero every counter after the snapshot, reads 0)
   * - 0x088
     - ``REPAIR_BURSTS``
     - RO
     - 0
     - runs of zeroed samples in the last received frame
   * - 0x08C
     - ``REPAIR_ZEROED``
     - RO
     - 0
     - zeroed samples in the last received frame
   * - 0x090
     - ``ERR_ENABLE``
     - RW
     - 0x3F0FFF
     - ``ERR_STATUS`` bits that set ``IRQ_STATUS.ERROR``
   * - 0x094
     - ``ECC_INJECT``
     - RW
     - 0
     - [7:0] ``BIT_A`` (code word bit), [15:8] ``BIT_B`` (second bit), [16] ``TWO_BITS``, [17] ``CONTINUOUS`` (every write), [18] ``ARM`` (cleared when a single injection is done), [21:20] ``MEMORY`` (0 chirp buffer, 1 tile buffers and block staging, 2 plane buffers), see ECC
   * - 0x098
     - ``ECC_CLEAR``
     - RW
     - 0
     - [0] ``CHIRP`` (reads 0), [1] ``TILE`` (reads 0), [2] ``PLANE`` (reads 0), write 1 to clear the counts and address of a memory
   * - 0x0A0 + 16 * m
     - ``ECC_CORRECTED[m]``
     - RO
     - 0
     - corrected reads of memory ``m`` (0 chirp buffer, 1 tile buffers and block staging, 2 plane buffers), saturating, ``m < NUM_ECC_MEMS``
   * - 0x0A4 + 16 * m
     - ``ECC_UNCORRECTED[m]``
     - RO
     - 0
     - reads of memory ``m`` with a double error, saturating, ``m < NUM_ECC_MEMS``
   * - 0x0A8 + 16 * m
     - ``ECC_ERR_ADDR[m]``
     - RO
     - 0
     - [19:0] ``ADDR`` (bank and word), [31] ``VALID``, first double error of memory ``m`` since its clear, ``m < NUM_ECC_MEMS``
   * - 0x100 to 0x13C
     - staging profile
     - RW
     - 0
     - see profile registers
   * - 0x180 to 0x1BC
     - committed profile
     - RO
     - 0
     - same layout, offset 0x80
   * - 0x200 + 16 * c
     - ``MEM_BEATS[c]``
     - RO
     - 0
     - data beats of client ``c`` at the last snapshot, ``c < NUM_WR_CLIENTS + NUM_RD_CLIENTS``
   * - 0x204 + 16 * c
     - ``MEM_BURSTS[c]``
     - RO
     - 0
     - bursts of client ``c`` at the last snapshot, ``c < NUM_WR_CLIENTS + NUM_RD_CLIENTS``
   * - 0x208 + 16 * c
     - ``MEM_ACTIVE[c]``
     - RO
     - 0
     - active cycles of client ``c`` (request offered or accepted beats not yet moved) at the last snapshot, ``c < NUM_WR_CLIENTS + NUM_RD_CLIENTS``
   * - 0x300 + 4 * x
     - ``ADC_SAT[x]``
     - RO
     - 0
     - [15:0], saturated samples of receive channel ``x`` in the last received frame, ``x < NUM_RX``

.. end generated register map

.. begin generated error status bits, Generated by scripts/gen_regs.py from scripts/sgr_registers.py. Do not edit.

.. list-table:: Error status bits
   :header-rows: 1

   * - bit
     - name
     - set when
   * - 0
     - ``chirp_short``
     - a chirp closed short
   * - 1
     - ``chirp_long``
     - beats were dropped outside a chirp
   * - 2
     - ``slot_error``
     - a chirp was written as zeros for its transmit slot
   * - 3
     - ``range_overflow``
     - a clip in DC removal, window or range FFT
   * - 4
     - ``doppler_overflow``
     - a clip in Doppler window, FFT or TDM correction
   * - 5
     - ``angle_overflow``
     - a clip in calibration or angle FFT
   * - 6
     - ``axi_error``
     - a SLVERR or DECERR response, logged in the ``AXI_ERR`` registers
   * - 7
     - ``ecc_double``
     - a read with a double error in a protected memory
   * - 8
     - ``excess_chirps``
     - chirps were dropped after a frame's last chirp
   * - 9
     - ``list_overflow``
     - a frame had more than ``LIST_DEPTH`` detections
   * - 10
     - ``adc_saturation``
     - a received frame had a nonzero saturation total
   * - 11
     - ``cube_format``
     - a compressed cube block was read with an exponent of 10 to 15
   * - 16
     - ``invalid_config``
     - a frame was refused for an invalid profile or invalid regions
   * - 17
     - ``no_free_slot``
     - a frame was refused for want of a free slot
   * - 18
     - ``disabled``
     - a frame was refused while ``CTRL.ENABLE`` was 0
   * - 19
     - ``abort_early_start``
     - a frame was aborted by a frame start on a port that had not finished it
   * - 20
     - ``ecc_corrected``
     - a read with a single error was corrected in a protected memory
   * - 21
     - ``abort_overflow``
     - a frame was aborted by a chirp buffer overflow

.. end generated error status bits

``IRQ_STATUS.ERROR`` is set whenever a bit of ``ERR_STATUS`` goes from 0 to 1. Any memory-port error response sets ``ERR_STATUS.axi_error``, and a received frame with a nonzero saturation total sets ``ERR_STATUS.adc_saturation``.

Register details:

- When several refusal reasons hold for one frame, each sets its ``ERR_STATUS`` bit and ``FRAMES_DROPPED`` counts the frame once.
- A write-one-to-clear and a new event on the same bit in the same cycle leave the bit set.
- ``FRAMES_DONE``, ``FRAMES_DROPPED``, ``FRAMES_ABORTED``, ``AXI_ERR_COUNT`` and the memory port counts are 32 bits and wrap. The ECC counts saturate at ``2^32 - 1``.
- A write of 1 to ``CTRL.COMMIT``, ``MEM_STAT_CTRL`` or ``ECC_CLEAR`` acts once, in the access cycle of the write, and the bit reads 0.
- ``STATUS.IDLE`` does not depend on ``ENABLE``.
- ``pstrb_i`` is ignored on reads. ``RING_RD_PTR`` accepts any value at any time.
- A region whose base plus size passes 2^40 is invalid.
- A granted frame locks its table banks from the cycle after its first accepted frame-start beat. The lock is checked in the first access cycle, so an access whose first access cycle is the beat's cycle or earlier is performed, and one from the next cycle on is refused. A refused frame locks nothing.
- A ``STATUS`` read whose setup cycle is two cycles after a granted frame's first accepted frame-start beat returns ``IDLE`` 0, and from three cycles after the beat it shows the frame's slot as FRONT. A read set up in the beat's cycle or the next does not yet show the frame. ``INGRESS_BUSY`` shows the frame in a read set up four or more cycles after the beat, and not in one set up earlier.
- The Doppler engine is offered the oldest frame not yet taken that has reached BACK. An older frame still in FRONT holds back a younger one, and aborted frames are skipped.
- The rule ``cfar_td >= 1`` applies whether or not ``cfar_doppler_en`` is set. The rules on ``cfar_tr`` and ``cfar_os_k`` that come with ``cfar_range_en`` do not apply while it is 0.
- ``REPAIR_BURSTS`` and ``REPAIR_ZEROED`` take the counts that the repair unit gives with the last chirp of each frame. The run count of a frame, capped at 65,535, goes into word 5 of its header, which carries 0 when no count arrived for the frame.

.. begin generated profile registers, Generated by scripts/gen_regs.py from scripts/sgr_registers.py. Do not edit.

.. list-table:: Profile registers (staging offsets)
   :header-rows: 1

   * - offset
     - fields
   * - 0x100
     - [3:0] ``n_log2``, [7:4] ``l_log2``, [8] ``compress`` (cube in block floating point)
   * - 0x104
     - [9:0] ``range_scale``
   * - 0x108
     - [7:0] ``doppler_scale``
   * - 0x10C
     - [5:0] ``az_scale``, [11:8] ``el_scale``, [20:16] ``peak_ratio_shift``
   * - 0x110
     - [4:0] ``power_shift``
   * - 0x114
     - [0] ``cfar_doppler_en``, [1] ``cfar_range_en``, [2] ``cfar_peak_en``, [5:4] ``cfar_mode`` (0 CA, 1 GO, 2 SO), [10:8] ``cfar_gd``, [20:16] ``cfar_td``, [26:24] ``cfar_gr``
   * - 0x118
     - [4:0] ``cfar_tr``, [13:8] ``cfar_os_k``
   * - 0x11C
     - [15:0] ``cfar_alpha_d``, [31:16] ``cfar_alpha_r``
   * - 0x120
     - [0] ``rwin_bank`` (range window), [1] ``dwin_bank`` (Doppler window), [2] ``cal_bank`` (calibration), [3] ``map_bank`` (channel map)
   * - 0x124
     - [0] ``repair_en``, [15:8] ``repair_thresh``, [21:16] ``repair_taper``
   * - 0x128
     - [9:0] ``repair_max_burst``
   * - 0x12C
     - [0] ``tdm_en``, [31:16] ``tdm_step``
   * - 0x130
     - [15:0] ``chirp_timeout`` (cycles)
   * - 0x134
     - [0] ``mode`` (0 TDM, 1 DDM), [6:4] ``ddm_bands`` (log2 of the band count M), [12:8] ``ddm_ambig_shift`` (ambiguity threshold), [27:16] ``tx_enable`` (DDM transmitters on, bit k transmitter k)
   * - 0x138
     - [3:0] ``tx0_band``, [7:4] ``tx1_band``, [11:8] ``tx2_band``, [15:12] ``tx3_band``, [19:16] ``tx4_band``, [23:20] ``tx5_band``, [27:24] ``tx6_band``, [31:28] ``tx7_band``
   * - 0x13C
     - [3:0] ``tx8_band``, [7:4] ``tx9_band``, [11:8] ``tx10_band``, [15:12] ``tx11_band``

.. end generated profile registers

Error status and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

``ERR_STATUS`` collects the errors of every frame and of the block itself. Bits [11:0] are set by the frame error events of the units, for either slot, and in addition:

- ``axi_error`` by every error response of the memory port, also one outside any frame;
- ``ecc_double`` by every read with a double error in a protected memory, whether or not a frame is flagged for it;
- ``list_overflow`` when the detection list closes a frame from which it dropped at least one detection;
- ``adc_saturation`` when a frame is received with a nonzero saturation total.

Bits [18:16] are set by the reasons of a refusal, bits 19 and 21 by the reason of an abort, and bit 20 by every corrected single error.

``IRQ_STATUS.ERROR`` is set in the cycle in which a bit of ``ERR_STATUS`` goes from 0 to 1 while the same bit of ``ERR_ENABLE`` is 1. ``ERR_ENABLE`` gates only ``ERROR``: every error is recorded in ``ERR_STATUS`` whatever its enable, and ``irq_o`` is still gated by ``IRQ_ENABLE.ERROR``. A bit that is already 1 sets nothing when its event repeats, and enabling a bit that is already 1 does not set ``ERROR`` either. A bit cleared by software and set again by a later event sets ``ERROR`` again. An event in the cycle of an ``ERR_ENABLE`` write is gated by the enable before the write. At reset every defined bit of ``ERR_ENABLE`` is 1.

A frame's header carries the flags that reached the frame before the header was formed. The point-cloud writer forms the header once the frame is Doppler-complete and its last record has been taken, without waiting for the B responses of its records. Three flags can come later: ``excess_chirps`` or ``chirp_long`` for an excess chirp or a stray beat on a port that has completed the frame in ingress, and ``axi_error`` for an error response to one of the frame's own ring writes. Such a flag always sets its ``ERR_STATUS`` bit, and it reaches the header only when it comes before the header is formed. A flag of ingress belongs to the frame that the port completed, never to a later frame, even when the other ports have started the next frame in the same slot. Once the sequencer has granted that slot to a later frame, the flag sets its ``ERR_STATUS`` bit only, and it reaches neither the later frame's header nor the stream flags of its abort. An abort of the later frame does not end the port's part in its completed frame, so its stray beats and excess chirp starts are still counted and flagged until its next frame start.

``IRQ_STATUS.FRAME_DONE`` is set when a header write completes and ``IRQ_STATUS.FRAME_DROPPED`` by every refusal and abort. ``irq_o`` is high exactly while ``IRQ_STATUS & IRQ_ENABLE`` is not zero, so it changes in the same cycle as the register that causes the change.

Stream faults of an aborted frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An aborted frame has no header, but the stream faults that ingress found in it still reach ``ERR_STATUS``, as they would for a frame that completes. In the cycle in which the abort sets its reason bit, ``ERR_STATUS`` also takes every one of the following flags that the frame raised up to and including the cycle of the abort:

- ``chirp_short`` for a chirp of the frame that a port closed short (early ``tlast``, timeout, or a chirp start while it was open);
- ``chirp_long`` for a beat of the frame counted in ``DROPPED_BEATS``;
- ``slot_error`` for a chirp of the frame opened with the wrong transmit slot, or whose ports disagree on one chirp-buffer half (the frame of the port that opened the half first);
- ``excess_chirps`` for a chirp counted in ``EXCESS_CHIRPS`` after a port's last chirp of the frame;
- ``adc_saturation`` for a sample of the frame at full scale that was stored into the chirp buffer.

Chirps that are open when the abort happens are not closed short, so the chirp that a frame start cuts off sets no ``chirp_short`` for the aborted frame. Flags that ingress raised before the abort are set again by the abort, which changes nothing while the bit is still 1. The flags of later units (``range_overflow`` and beyond) are not reported for an aborted frame. ``axi_error``, ``ecc_double`` and ``ecc_corrected`` come from their own events whatever the frame. ``ADC_SAT`` is not updated by an aborted frame.

Memory port counters
~~~~~~~~~~~~~~~~~~~~

The memory port counts the beats, bursts and active cycles of each client in free-running counters. Software reads them through snapshots, so that one read-out is a consistent set:

- A write with ``MEM_STAT_CTRL.SNAPSHOT`` set copies the counts of every client since the last clear into ``MEM_BEATS``, ``MEM_BURSTS`` and ``MEM_ACTIVE``, all in the access cycle of the write. The registers then hold their values until the next snapshot.
- A write with ``MEM_STAT_CTRL.CLEAR`` set zeroes the counts. With both bits set, the snapshot is taken before the clear.
- A beat counts at its W or R handshake and a burst at its AW or AR handshake, so a request split at 4 KiB counts each of its AXI bursts once. ``MEM_ACTIVE`` counts the cycles in which the client offers a request to the port or has beats of an accepted request not yet moved. A write beat has moved at its W handshake, and a read beat two cycles after its R handshake, when it reaches the client.
- Read beats reach the counts four cycles after their handshake, and every other event two cycles after it. A snapshot or clear therefore covers the write beats, the bursts and the active cycles up to two cycles before its access cycle and the read beats up to four cycles before it. Later events count towards the next one, so no event is lost or counted twice across snapshots and clears.
- Reset zeroes the counts, and the registers read 0 until the first snapshot.

A useful-beat ratio over an interval is measured by a clear at its start and a snapshot at its end, or by the difference of two snapshots.

Tables
~~~~~~

Each table has two banks. Entry ``i`` of a bank is the 32-bit word at the bank's base plus ``4 * i``. An index at or beyond the table's length is refused with ``PSLVERR``.

.. list-table::
   :header-rows: 1

   * - table
     - bank 0
     - bank 1
     - length
     - entry
   * - range window
     - 0x4000
     - 0x5000
     - ``RANGE_MAX``
     - [15:0] unsigned coefficient, 32768 is one
   * - Doppler window
     - 0x6000
     - 0x6400
     - ``LOOPS_MAX``
     - [15:0] unsigned coefficient, 32768 is one
   * - calibration
     - 0x6800
     - 0x6C00
     - ``NUM_VCH``
     - [15:0] I, [31:16] Q, signed, 16384 is one
   * - channel map
     - 0x7000
     - 0x7400
     - ``NUM_VCH``
     - [5:0] azimuth column, [11:8] elevation row, [15] valid

Errors
------

.. list-table::
   :header-rows: 1

   * - case
     - action
   * - chirp with fewer than ``N`` beats on a port, or closed by timeout or a new chirp start
     - missing samples are zero, ``chirp_short``
   * - beats after a chirp closed and before the next chirp start
     - dropped and counted, ``chirp_long``
   * - transmit slot out of sequence or different across ports
     - chirp written as zeros at the expected index, ``slot_error``
   * - frame start before ``L * NUM_TX`` chirps on a port
     - frame aborted, slot freed after its writes return, ``FRAMES_ABORTED``, interrupt, no header, ``abort_early_start``
   * - chirp start into a chirp-buffer half that has not been released
     - as above, ``abort_overflow``
   * - no free slot, invalid profile (including the DDM and VD rules) or regions, block disabled
     - frame refused before taking a slot, ``FRAMES_DROPPED``, interrupt, no header
   * - chirps after the last one of a frame
     - dropped and counted, ``excess_chirps``
   * - clip in a stage
     - sticky flag of that stage in the header
   * - AXI SLVERR or DECERR
     - logged and counted, ``axi_error``, data used as returned
   * - more than ``LIST_DEPTH`` detections
     - first ``LIST_DEPTH`` kept, rest counted, ``list_overflow``
   * - ring full
     - point-cloud writer stalls, ``STATUS.RING_FULL``
   * - sample at full scale from an ADC
     - counted per channel, ``adc_saturation``
   * - single error read from the chirp, tile, staging or plane memory
     - corrected, counted in ``ECC_CORRECTED``, ``ERR_STATUS.ecc_corrected``
   * - double error read from the chirp, tile, staging or plane memory
     - data used as read, counted in ``ECC_UNCORRECTED``, first address logged, ``ecc_double``
   * - compressed cube block read with an exponent of 10 to 15
     - decoded with exponent 9, ``cube_format``

Every case of this table except the full ring sets its bit in ``ERR_STATUS``, and the cases that belong to a frame also set the frame's flag in its header if they come before the header is formed (see error status and interrupt).

ECC
~~~

The chirp buffer and the tile buffers keep every word with Hsiao SECDED check bits, placed above the data in the code word. A chirp-buffer word is one port's beat of 128 bits with 9 check bits (137 bits). A tile-buffer word is two samples of 64 bits with 8 check bits (72 bits). Every word read is checked in the read pipeline, at full rate:

- A single-bit error, in a data or a check bit, is corrected. The data goes on unchanged and the read counts as corrected.
- A double-bit error cannot be corrected. The word goes on as read, the read counts as uncorrectable and the frame is flagged ``ecc_double``. The frame still completes.

In ingress the flag is set on the beat that carries the word and on every later beat of its chirp, and so reaches the frame through the cube writer. In the cube writer it is set in the frame's error flags given at its completion. Exactly these reads are decoded and counted:

- A chirp-buffer word is read once for each of the two channel pairs that it holds, so it counts twice. The reads start when every port has closed the chirp. Samples that are zero filled (past a port's count in a short chirp, or every sample of a chirp with ``slot_error``) are not read and count nothing.
- A chirp of an aborted frame whose half is released by the abort is never read. A half whose read has already started when its frame is aborted is read to the end and counts as above.
- A tile-buffer word is read once, when the cube writer reads its beat (all four banks of the tile at one address) into its output queue ahead of the AXI write. Every word of a tile of a frame that completes is read and counted exactly once.
- Of an aborted tile, beats read before the abort are counted, beats in the four read stages when the tile is dropped are not, and the rest are never read. Those counts never flag a frame.
- A staging word of a compressed frame is read once, when the eighth pair of its block arrives at its range bin. Of an aborted frame, words read before the abort are counted and the rest are never read.

So after one single-bit, single-shot injection into a frame that completes, ``ECC_CORRECTED[0]`` rises by exactly 2 for the chirp buffer (0 if the word is zero filled on read) and ``ECC_CORRECTED[1]`` by exactly 1 for the tile buffers.

Each memory reports every cycle the number of corrected and of uncorrectable reads in that cycle and the address of one uncorrectable word (the lowest bank, where a tile-buffer beat has several), with the bank in the bits above the word.

.. list-table::
   :header-rows: 1

   * - memory
     - bank
     - word
   * - chirp buffer
     - ``half * NUM_RX/4 + port``
     - sample index, ``log2(RANGE_MAX)`` bits
   * - tile buffer
     - ``tile * 4 + w mod 4``
     - ``bin * 8 + w / 4``, ``log2(RANGE_MAX) + 3`` bits
   * - block staging (memory 1)
     - ``8 + p``
     - ``bin``, in the same ``log2(RANGE_MAX) + 3`` bits

Here ``w = (chirp mod (64/NUM_RX)) * NUM_RX/2 + pair`` is the word of a channel pair's bin in its tile, and the tiles are filled alternately from tile 0 after reset. In a compressed frame a tile holds ``128 / NUM_RX`` chirps, and block ``j`` (0 to 7) of a bin fills word ``bin * 8 + j`` in all four banks, bank ``b`` holding bits ``[64b + 63 : 64b]`` of the block. A staging word holds the two channels of pair position ``p`` (0 to 6) of a block at one range bin, where ``p = (chirp mod (16 / NUM_RX)) * NUM_RX / 2 + pair``. Staging words have 64 data bits and 8 check bits like tile words. Where a tile write and a staging write fall in one cycle, a single-shot injection goes into the tile word, because its bank number is lower.

The plane buffers keep every word of four samples (channel group ``g`` of one loop or bin) with 9 check bits, 137 bits in all. The compute read and each half of a write-back beat are checked, so a word counts once when compute reads it and once when write-back reads it. A double error sets ``ecc_double`` for the frame that owns the buffer. The uncorrectable address is ``{buffer, bank, word}`` with the buffer in bits [19:18], the bank ``g mod 6`` in bits [17:15] and the word ``l * NUM_RX / 2 + g / 6`` below. Of several uncorrectable reads in one cycle the compute read is logged, then the low and then the high half of a write-back beat. A single-shot injection goes into the compute result word when one is written in the same cycle as a fill beat, and otherwise into the low word of the fill beat. In a compressed frame a fill beat is four words (groups ``4k`` to ``4k + 3`` of one row) and a write-back beat reads the same four words, each checked. There "the low word" is the word of group ``4k``, and uncorrectable reads are logged in group order after the compute read.

An injection flips ``bit_a``, and ``bit_b`` as well with ``two_bits``, of the code word as it is written (bits 0 up are data, the check bits follow). An index past the code word flips nothing. A single shot takes the first write after it is armed. Where several banks are written in that cycle, the lowest-numbered bank takes it. ``injected`` then pulses for one cycle, and the memory takes no further single shot until ``armed`` has been cleared. A continuous injection flips every write of every bank while it is armed, and ``injected`` is set once for each cycle with a write.

Control counts the ECC events of each protected memory ``m`` (0 chirp buffer, 1 tile buffers and block staging, 2 plane buffers):

- ``ECC_CORRECTED[m]`` counts the reads whose single error was corrected, and ``ECC_UNCORRECTED[m]`` the reads with a double error. A memory can report several reads in one cycle, and each read counts.
- ``ECC_ERR_ADDR[m]`` holds the bank and word of the first double error since reset or since the last clear of the memory, with ``VALID`` set. Later double errors leave it unchanged.
- A write of 1 to bit ``m`` of ``ECC_CLEAR`` zeroes both counts of memory ``m`` and its ``VALID``. Events reach the counts one cycle after the memory reports them, and an event that reaches them in the cycle of a clear is counted after the clear.
- A corrected read sets ``ERR_STATUS.ecc_corrected`` and a double error sets ``ERR_STATUS.ecc_double``. The unit that read the word flags ``ecc_double`` for the frame it belongs to.

``ECC_INJECT`` corrupts stored code words on purpose, so that software can test the error paths of a part in the field. A write with ``ARM`` set selects the memory ``MEMORY`` and code word bit ``BIT_A``, and with ``TWO_BITS`` also bit ``BIT_B``. Bits are numbered from data bit 0, with the check bits above the data bits.

- The next write into the selected memory stores its code word with the selected bits inverted. ``ARM`` returns to 0 in the cycle after that write, so exactly one write is corrupted.
- With ``CONTINUOUS`` set every write into the memory is corrupted, until software writes ``ARM`` to 0.
- A write of ``ECC_INJECT`` in the cycle in which an injection is made takes effect, and that injection does not clear the new ``ARM``.
- ``MEMORY`` 3 arms nothing. ``BIT_B`` must differ from ``BIT_A``, and a bit number beyond the code word flips nothing.

One inverted bit is corrected when the word is read and counts in ``ECC_CORRECTED``, two count in ``ECC_UNCORRECTED``. A word that is overwritten before it is read counts nothing.

Reset
-----

There is one clock domain and one reset. ``rst_ni`` is asserted asynchronously and released through a two-flop synchronizer, so the block leaves reset on the second rising edge after ``rst_ni`` rises. Reset sets every register to the reset value of the register map (0 except ``ID``, ``BUILD``, ``STATUS.IDLE`` and ``ERR_ENABLE``), clears every counter, state machine and pointer, returns both slots to FREE, clears the committed and staging profiles, and empties every FIFO. RAM contents, including the tables, are not reset. While the block is in reset ``s_axis_tready_o``, ``pready_o`` and every AXI valid and ready output are low, so no port accepts a transfer. The first stream beat, APB access or AXI response after the block has left reset is handled as in normal operation.

An APB transfer that the host holds through reset, because its setup cycle fell in reset or because reset came during its access phase, is decoded afresh in the first cycle after reset, as if that cycle were its setup cycle. It then completes with one wait state, or two for a read in 0x4000 to 0x7FFF. A write takes effect on the registers as reset left them, and a read returns what a read set up in that cycle would.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - APB write to a table bank that a FRONT or BACK slot selects
     - refused with ``PSLVERR``, table unchanged
   * - ``CTRL.COMMIT`` in or after the cycle of a frame's first accepted frame-start beat
     - the frame gets the previous committed profile, and it is checked for the grant, while a read of the committed profile returns the new set
   * - ``CTRL.ENABLE`` write, region register write or a slot going FREE in or after the cycle of a frame's first accepted frame-start beat
     - the frame is granted or refused on ``ENABLE``, the regions and the slot states of the beat's cycle, and a refusal reports the reasons that held then
   * - region register write in the second cycle after the first accepted frame-start beat of a frame that is granted
     - refused with ``PSLVERR``, because the frame holds its slot from the beat
   * - frame starts on two ports in the same cycle
     - one frame request
   * - watermark update against an angle snapshot read of the same plane
     - the read is issued only after the watermark count exceeds ``r``, in a later cycle
   * - two channels mapped to one grid cell
     - the higher channel wins
   * - in a DDM frame, a channel of a disabled transmitter and an enabled channel mapped to one grid cell
     - the enabled channel's sample stays, because the disabled channel is skipped
   * - a TDM, DDM or VD frame in one slot while a frame of another mode is in the other, or a ``vd`` change committed while the previous frame is still in the angle engine
     - each frame is processed in the mode of the profile it latched, and records and headers stay in frame and list order
   * - the last plane of one frame and the first plane of the next in the Doppler engine at different transform sizes (a TDM frame of ``L = 128`` and a VD frame of ``L = 128``)
     - each plane is transformed at the size of its own frame (``L``, or ``L/2`` in a VD frame), with its own power row length and row mapping, and the results of both frames are those of the Signal processing section
   * - the end of a VD frame directly behind its last detection, while that detection is still in the decision or the walk
     - the header is written after that detection's records, and the slot stays BACK until the header's B response
   * - ring writer against a write of ``RING_RD_PTR``
     - the writer sees the new value within four cycles and never writes a byte that was not free under the value it used
   * - region register write while not idle
     - refused with ``PSLVERR``
   * - error events from two units for one slot in the same cycle
     - both are recorded
   * - frame request while the other slot is still draining an aborted frame
     - granted if a slot is FREE, the draining slot stays FRONT until its writes return
