  // FEATURE REGISTERS
  localparam logic [15:0] REG_AXI_ERR_INFO = 16'h03c;
  localparam logic [15:0] REG_AXI_ERR_ADDR_LO = 16'h040;
  localparam logic [15:0] REG_REPAIR_BURSTS = 16'h088;
  localparam logic [15:0] REG_REPAIR_ZEROED = 16'h08c;
  localparam logic [15:0] REG_ERR_ENABLE = 16'h090;
  localparam logic [15:0] REG_ECC_INJECT = 16'h094;
  localparam logic [15:0] REG_ECC_CLEAR = 16'h098;
  localparam logic [15:0] REG_ECC_COUNTS = 16'h0a0;  // corrected, uncorrected, address at +0, +4, +8

  localparam int unsigned ERR_CHIRP_SHORT = 0;
  localparam int unsigned ERR_CHIRP_LONG = 1;
  localparam int unsigned ERR_SLOT_ERROR = 2;
  localparam int unsigned ERR_RANGE_OVERFLOW = 3;
  localparam int unsigned ERR_DOPPLER_OVERFLOW = 4;
  localparam int unsigned ERR_ANGLE_OVERFLOW = 5;
  localparam int unsigned ERR_AXI_ERROR = 6;
  localparam int unsigned ERR_ECC_DOUBLE = 7;
  localparam int unsigned ERR_EXCESS_CHIRPS = 8;
  localparam int unsigned ERR_LIST_OVERFLOW = 9;
  localparam int unsigned ERR_ADC_SATURATION = 10;
  localparam int unsigned ERR_INVALID_CONFIG = 16;
  localparam int unsigned ERR_NO_FREE_SLOT = 17;
  localparam int unsigned ERR_DISABLED = 18;
  localparam int unsigned ERR_ABORT_EARLY_START = 19;
  localparam int unsigned ERR_ECC_CORRECTED = 20;
  localparam int unsigned ERR_ABORT_OVERFLOW = 21;
  localparam logic [31:0] ERR_ENABLE_RESET = 32'h003f_0fff;

  localparam int unsigned ECC_MEMORIES = 3;  // chirp buffer, tile buffers, plane buffers
  // A chirp-buffer word is decoded once for each of its two channel pairs. A plane-buffer word
  // taken from a fill beat is read once by compute and then overwritten by its result.
  localparam int unsigned ECC_READS_PER_WORD[ECC_MEMORIES] = '{2, 1, 1};
  localparam int unsigned ECC_ARM_BIT = 18;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam int unsigned CLIENT_DOPPLER_WRITE = 1;
  localparam int unsigned CLIENT_ANGLE_READ = 4;

  // CFAR profile word 5 and 6 fields
  function automatic logic [31:0] cfar_word(bit doppler, bit range, bit peak, int unsigned mode,
                                            int unsigned gd, int unsigned td, int unsigned gr);
    return 32'(doppler) | 32'(range) << 1 | 32'(peak) << 2 | 32'(mode) << 4 | 32'(gd) << 8 |
        32'(td) << 16 | 32'(gr) << 24;
  endfunction

  // ABORT REASONS
  // Scenarios that never clear ERR_STATUS check its abort and stream bits once at the end. An
  // aborted frame keeps the stream flags raised up to its abort, as a completed frame does.
  localparam logic [31:0] ABORT_AND_STREAM_BITS = 32'h1 << ERR_CHIRP_SHORT |
      32'h1 << ERR_CHIRP_LONG | 32'h1 << ERR_SLOT_ERROR | 32'h1 << ERR_EXCESS_CHIRPS |
      32'h1 << ERR_ABORT_EARLY_START | 32'h1 << ERR_ABORT_OVERFLOW;

  task automatic check_abort_bits(logic [31:0] expected);
    logic [31:0] status;
    reg_read(REG_ERR_STATUS, status);
    $fwrite(events_fd, "err_status %0d %08h\n", segment, status);
    if ((status & ABORT_AND_STREAM_BITS) != expected) begin
      fail($sformatf("ERR_STATUS %h, expected %h in the abort and stream bits %h", status,
                     expected, ABORT_AND_STREAM_BITS));
    end
  endtask

  // REPAIR COUNTS
  // The counts of a frame are given after its last chirp has passed the repair unit, which takes
  // N * NUM_RX / 2 cycles from the chirp buffer, and stay until the next frame's last chirp.
  task automatic note_repair_counts(int frame);
    logic [31:0] bursts;
    logic [31:0] zeroed;
    repeat (4 * (NUM_RX << committed[0][3:0]) + 2000) @(posedge clk);
    reg_read(REG_REPAIR_BURSTS, bursts);
    reg_read(REG_REPAIR_ZEROED, zeroed);
    $fwrite(events_fd, "repair %0d %0d %0d %0d\n", segment, frame, bursts, zeroed);
  endtask

  // Frames sent as send_good_frames does, with the repair counts read after each
  task automatic send_counted_frames(int first, int count);
    int unsigned base = frames_seen;
    for (int k = 0; k < count; k++) begin
      if (k >= 2) wait_frames(base + k - 1, 1_500_000);
      send_frame(first + k);
      note_repair_counts(first + k);
    end
  endtask

  // CFAR RANGE EDGES
  // The widest window (Gr 4, Tr 16) with GO in Doppler on frame 0 and the narrowest (Gr 0, Tr 1)
  // with SO on frame 1, range and local-peak tests on in both.
  task automatic run_cfar_edges();
    staged[5] = cfar_word(1'b1, 1'b1, 1'b1, 1, 2, 4, 4);
    staged[6] = 32'd16 | 32'd24 << 8;
    staged[7] = 32'd200 | 32'd1024 << 16;
    program_profile();
    send_frame(0);
    note_repair_counts(0);
    staged[5] = cfar_word(1'b1, 1'b1, 1'b1, 2, 1, 2, 0);
    staged[6] = 32'd1 | 32'd2 << 8;
    staged[7] = 32'd800 | 32'd768 << 16;
    program_profile();
    send_frame(1);
    note_repair_counts(1);
    finish(2, 1);
  endtask

  // INTERFERENCE REPAIR
  task automatic run_repair();
    staged[9] = 32'h1 | 32'd48 << 8 | 32'd8 << 16;  // repair_en, thresh 3.0, taper 8
    staged[10] = 32'd96;  // repair_max_burst
    program_profile();
    send_counted_frames(0, 2);
    finish(2, 1);
  endtask

  // ABORT WITH REPAIR
  // The next frame start cuts frame 0 off after chirp 191, while that chirp is still being read
  // into the repair unit. With +abort_open_tail=K every port, or only +abort_open_port, leaves off
  // the last K beats of chirp 191 and its TLAST, so the chirp is still open there at the abort. The
  // aborted frame gives no counts, so REPAIR_BURSTS and REPAIR_ZEROED must still read 0 while frame
  // 1 streams.
  localparam int unsigned ABORT_REPAIR_CHIRPS = 192;

  task automatic run_abort_repair();
    int unsigned open_tail = 0;
    int open_port = -1;
    void'($value$plusargs("abort_open_tail=%d", open_tail));
    void'($value$plusargs("abort_open_port=%d", open_port));
    staged[9] = 32'h1 | 32'd48 << 8 | 32'd8 << 16;  // repair_en, thresh 3.0, taper 8
    staged[10] = 32'd96;  // repair_max_burst
    program_profile();
    if (open_tail != 0) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (open_port >= 0 && open_port != p) continue;
        fault_drop_tail[p][g_xcvr[0].u_xcvr.fault_key(0, ABORT_REPAIR_CHIRPS - 1)] = open_tail;
      end
    end
    expect_abort(0);
    send_frame(0, ABORT_REPAIR_CHIRPS);
    fork
      send_frame(1);
      begin
        logic [31:0] bursts;
        logic [31:0] zeroed;
        repeat (4 * (NUM_RX << committed[0][3:0]) + 2000) @(posedge clk);
        reg_read(REG_REPAIR_BURSTS, bursts);
        reg_read(REG_REPAIR_ZEROED, zeroed);
        if (bursts != 0 || zeroed != 0) begin
          fail($sformatf("REPAIR_BURSTS %0d REPAIR_ZEROED %0d after an aborted frame, expected 0",
                         bursts, zeroed));
        end
      end
    join
    note_repair_counts(1);
    finish(1, 1, 1);
  endtask

  // TDM-MIMO
  // The same moving target with the correction on (frame 0) and off (frame 1)
  task automatic run_tdm();
    int unsigned loops = 1 << committed[0][7:4];
    int unsigned step = (65536 + NUM_TX * loops / 2) / (NUM_TX * loops);  // rounded
    staged[11] = 32'h1 | step << 16;
    program_profile();
    send_frame(0);
    note_repair_counts(0);
    staged[11] = step << 16;
    program_profile();
    send_frame(1);
    note_repair_counts(1);
    finish(2, 1);
  endtask

  // ECC
  task automatic ecc_counts(int unsigned memory, output logic [31:0] corrected,
                            output logic [31:0] uncorrected, output logic [31:0] address);
    reg_read(REG_ECC_COUNTS + 16'(16 * memory), corrected);
    reg_read(REG_ECC_COUNTS + 16'(16 * memory + 4), uncorrected);
    reg_read(REG_ECC_COUNTS + 16'(16 * memory + 8), address);
  endtask

  // One injection, taken by the memory's next write
  task automatic ecc_arm(int unsigned memory, int unsigned bit_a, int bit_b);
    logic [31:0] value = 32'(bit_a) | 32'(memory) << 20 | 32'h1 << ECC_ARM_BIT;
    if (bit_b >= 0) value |= 32'(bit_b) << 8 | 32'h1 << 16;
    reg_write(REG_ECC_INJECT, value);
    $fwrite(events_fd, "ecc_arm %0d %0d %0d %0d %0d\n", segment, memory, bit_a, bit_b, cycle);
  endtask

  task automatic ecc_wait_taken(int unsigned memory, longint unsigned timeout);
    logic [31:0] value;
    longint unsigned limit = cycle + timeout;
    do begin
      repeat (20) @(posedge clk);
      reg_read(REG_ECC_INJECT, value);
      if (value[ECC_ARM_BIT] && cycle > limit) begin
        fail($sformatf("ECC_INJECT %h still armed for memory %0d after %0d cycles", value, memory,
                       timeout));
        return;
      end
    end while (value[ECC_ARM_BIT]);
    $fwrite(events_fd, "ecc_injected %0d %0d %0d\n", segment, memory, cycle);
  endtask

  // Frame 0 takes a single-bit error in each memory and must stay bit-true. Frame 1 takes a
  // double-bit error in the chirp buffer and is flagged ecc_double. Frame 2 is clean.
  task automatic run_ecc();
    logic [31:0] corrected;
    logic [31:0] uncorrected;
    logic [31:0] address;
    logic [31:0] status;
    for (int unsigned m = 0; m < ECC_MEMORIES; m++) begin
      ecc_counts(m, corrected, uncorrected, address);
      if (corrected != 0 || uncorrected != 0 || address[31]) begin
        fail($sformatf("ECC memory %0d counts %0d %0d address %h before any injection", m,
                       corrected, uncorrected, address));
      end
    end
    reg_write(REG_ERR_STATUS, 32'hffff_ffff);

    // single-bit errors
    fork
      send_frame(0);
      begin
        ecc_arm(0, 5, -1);
        ecc_wait_taken(0, 200_000);
        ecc_arm(1, 17, -1);
        ecc_wait_taken(1, 200_000);
        ecc_arm(2, 30, -1);
        ecc_wait_taken(2, 2_000_000);
      end
    join
    note_repair_counts(0);
    wait_frames(1, 1_500_000);
    for (int unsigned m = 0; m < ECC_MEMORIES; m++) begin
      ecc_counts(m, corrected, uncorrected, address);
      $display("figure ECC memory %0d after one single-bit error: %0d corrected, %0d uncorrected",
               m, corrected, uncorrected);
      if (corrected != ECC_READS_PER_WORD[m]) begin
        fail($sformatf("ECC_CORRECTED[%0d] %0d after a single-bit injection, expected %0d", m,
                       corrected, ECC_READS_PER_WORD[m]));
      end
      if (uncorrected != 0 || address[31]) begin
        fail($sformatf("ECC memory %0d: %0d uncorrected, address %h after single-bit errors", m,
                       uncorrected, address));
      end
    end
    reg_read(REG_ERR_STATUS, status);
    if (!status[ERR_ECC_CORRECTED] || status[ERR_ECC_DOUBLE]) begin
      fail($sformatf("ERR_STATUS %h after single-bit errors, expected ecc_corrected without ecc_double",
                     status));
    end
    reg_write(REG_ERR_STATUS, 32'h1 << ERR_ECC_CORRECTED);
    reg_write(REG_ECC_CLEAR, 32'h7);
    for (int unsigned m = 0; m < ECC_MEMORIES; m++) begin
      ecc_counts(m, corrected, uncorrected, address);
      if (corrected != 0) fail($sformatf("ECC_CORRECTED[%0d] %0d after ECC_CLEAR", m, corrected));
    end

    // double-bit error in the chirp buffer, on the first word of frame 1
    ecc_arm(0, 3, 9);
    $fwrite(events_fd, "ecc_double %0d 1\n", segment);
    send_frame(1);
    ecc_wait_taken(0, 10);
    note_repair_counts(1);
    wait_frames(2, 1_500_000);
    ecc_counts(0, corrected, uncorrected, address);
    $display("figure ECC chirp buffer after one double-bit error: %0d corrected, %0d uncorrected, address %h",
             corrected, uncorrected, address);
    if (uncorrected != ECC_READS_PER_WORD[0] || corrected != 0 || !address[31]) begin
      fail($sformatf("ECC chirp buffer: %0d corrected, %0d uncorrected, address %h %s %0d", corrected,
                     uncorrected, address, "after a double-bit injection, expected uncorrected",
                     ECC_READS_PER_WORD[0]));
    end
    // Frame 0 had an even number of chirps, so the injected word is sample 0 of port 0 in half 0
    if (address != 32'h8000_0000) begin
      fail($sformatf("ECC_ERR_ADDR[0] %h, expected 80000000 (half 0, port 0, sample 0)", address));
    end
    reg_read(REG_ERR_STATUS, status);
    if (!status[ERR_ECC_DOUBLE]) fail($sformatf("ERR_STATUS %h without ecc_double", status));
    reg_write(REG_ERR_STATUS, 32'hffff_ffff);
    reg_write(REG_ECC_CLEAR, 32'h7);

    // clean frame
    send_frame(2);
    note_repair_counts(2);
    finish(3, 1);
    reg_read(REG_ERR_STATUS, status);
    if (status[ERR_ECC_DOUBLE] || status[ERR_ECC_CORRECTED]) begin
      fail($sformatf("ERR_STATUS %h after the clean frame", status));
    end
    for (int unsigned m = 0; m < ECC_MEMORIES; m++) begin
      ecc_counts(m, corrected, uncorrected, address);
      if (corrected != 0 || uncorrected != 0 || address[31]) begin
        fail($sformatf("ECC memory %0d counts %0d %0d address %h after the clean frame", m,
                       corrected, uncorrected, address));
      end
    end
  endtask

  // INJECTION BITS PAST THE CODE WORD
  // A bit number past the code word is a legal setting that flips nothing. Each frame is armed
  // while the block is idle, the plane buffers (137-bit words) in frames 0 and 1, and the chirp
  // buffer (137 bits) in frames 2 and 3, which then arm the tile buffers (72 bits) once the chirp
  // buffer has taken its shot. Every frame must be bit-true with no ECC count.
  task automatic ecc_expect_clean(string when);
    logic [31:0] corrected;
    logic [31:0] uncorrected;
    logic [31:0] address;
    logic [31:0] status;
    for (int unsigned m = 0; m < ECC_MEMORIES; m++) begin
      ecc_counts(m, corrected, uncorrected, address);
      if (corrected != 0 || uncorrected != 0 || address[31]) begin
        fail($sformatf("ECC memory %0d counts %0d corrected, %0d uncorrected, address %h %s", m,
                       corrected, uncorrected, address, when));
      end
    end
    reg_read(REG_ERR_STATUS, status);
    if (status[ERR_ECC_DOUBLE] || status[ERR_ECC_CORRECTED]) begin
      fail($sformatf("ERR_STATUS %h %s", status, when));
    end
  endtask

  task automatic run_ecc_past_word();
    int unsigned first_memory[4] = '{2, 2, 0, 0};
    int unsigned first_bit[4] = '{137, 250, 137, 255};
    int unsigned tile_bit[4] = '{0, 0, 72, 200};
    logic [31:0] value;

    reg_write(REG_ERR_STATUS, 32'hffff_ffff);
    ecc_expect_clean("before any injection");
    for (int f = 0; f < 4; f++) begin
      wait_idle(2_000_000);
      ecc_arm(first_memory[f], first_bit[f], -1);
      reg_read(REG_ECC_INJECT, value);
      $display("figure frame %0d: ECC_INJECT %h armed while idle", f, value);
      fork
        send_frame(f);
        begin
          ecc_wait_taken(first_memory[f], 2_000_000);
          if (tile_bit[f] != 0) begin
            ecc_arm(1, tile_bit[f], -1);
            ecc_wait_taken(1, 200_000);
          end
        end
      join
      wait_frames(f + 1, 1_500_000);
      ecc_expect_clean($sformatf("after frame %0d", f));
    end
    finish(4, 1);
  endtask

  // ERROR TABLE
  // The frame-done handler stays off, so that irq_o shows ERROR alone. Frames are waited for
  // through FRAMES_DONE and the ring is handed back at once.
  int unsigned table_frame = 0;  // frame argument of the next stream command
  int unsigned table_done = 0;  // headers expected so far
  logic [31:0] table_seen = 0;  // ERR_STATUS bits that the table has raised

  task automatic table_wait_done(longint unsigned timeout);
    logic [31:0] value;
    longint unsigned limit = cycle + timeout;
    do begin
      repeat (200) @(posedge clk);
      reg_read(REG_FRAMES_DONE, value);
      if (cycle > limit) begin
        fail($sformatf("FRAMES_DONE %0d after %0d cycles, expected %0d", value, timeout,
                       table_done));
        return;
      end
    end while (value < table_done);
    reg_read(REG_RING_WR_PTR, value);
    reg_write(REG_RING_RD_PTR, value);
  endtask

  // Every bit of expected is set, irq_o is high through ERROR, and each set bit clears alone when
  // written with one. Bits in allowed may also be set and are cleared with them. Bits in ignored
  // are left for a later check.
  // Every frame that completes in the list64 build with this scene keeps more detections than the
  // list holds, so list_overflow may come with any step that lets a frame finish.
  localparam logic [31:0] FRAME_LIST_OVERFLOW = 32'h1 << ERR_LIST_OVERFLOW;

  task automatic table_expect(logic [31:0] expected, logic [31:0] allowed, string name,
                              logic [31:0] ignored = 0);
    logic [31:0] status;
    logic [31:0] irq_status;
    logic [31:0] left;
    repeat (10) @(posedge clk);
    reg_read(REG_ERR_STATUS, status);
    reg_read(REG_IRQ_STATUS, irq_status);
    $display("tb_top: %s: ERR_STATUS %h, IRQ_STATUS %h, irq_o %b", name, status, irq_status, irq);
    $fwrite(events_fd, "error_table %0d %s %08h %08h\n", segment, name, status, expected);
    if ((status & expected) != expected) begin
      fail($sformatf("%s: ERR_STATUS %h, expected bits %h", name, status, expected));
    end
    if ((status & ~(expected | allowed | ignored)) != 0) begin
      fail($sformatf("%s: ERR_STATUS %h has bits beyond %h", name, status,
                     expected | allowed | ignored));
    end
    if (!irq_status[IRQ_ERROR] || irq !== 1'b1) begin
      fail($sformatf("%s: IRQ_STATUS %h, irq_o %b, expected ERROR", name, irq_status, irq));
    end
    table_seen |= status & expected;
    left = status;
    for (int b = 0; b < 32; b++) begin
      if (status[b] && !ignored[b]) begin
        logic [31:0] after;
        reg_write(REG_ERR_STATUS, 32'h1 << b);
        reg_read(REG_ERR_STATUS, after);
        left[b] = 1'b0;
        // a bit of ignored may rise meanwhile
        if ((after & ~ignored) != (left & ~ignored)) begin
          fail($sformatf("%s: ERR_STATUS %h after clearing bit %0d, expected %h", name, after, b,
                         left));
        end
        left = after;
      end
    end
    reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_ERROR);
    @(posedge clk);
    if (irq !== 1'b0) fail($sformatf("%s: irq_o still high after ERROR was cleared", name));
  endtask

  // A refused frame: the stream makes its request with a few chirps
  task automatic table_refused(int unsigned chirps);
    send_frame(table_frame, chirps);
    table_frame++;
    if (enabled) begin
      granted--;
      refusals++;
      $fwrite(events_fd, "refuse %0d %0d\n", segment, requests - 1);
    end
  endtask

  task automatic table_frame_sent(int chirps = -1);
    send_frame(table_frame, chirps);
    table_frame++;
  endtask

  task automatic run_error_table();
    logic [31:0] value;
    logic [31:0] saved[PROFILE_WORDS];
    int unsigned plane = (NUM_VCH * 4) << committed[0][7:4];
    int unsigned planes = 1 << committed[0][3:0];
    int unsigned chirps = NUM_TX << committed[0][7:4];
    int unsigned limit = 2 * chirp_period - (beat_interval << 7) - (128 * NUM_RX / 2);
    logic [31:0] stream_flags = 32'h1 << ERR_CHIRP_SHORT | 32'h1 << ERR_CHIRP_LONG |
        32'h1 << ERR_SLOT_ERROR;
    logic [31:0] beats_before;
    target_t saturating = '{range_bin: 52.3, doppler_bin: 4.0, azimuth: 0.0, elevation: 0.0,
                        amplitude: 1.5, phase: 0.0};

    handler_enable = 1'b0;
    wait (!handler_busy);
    reg_expect(REG_ERR_ENABLE, ERR_ENABLE_RESET, "ERR_ENABLE after reset");
    reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_ERROR);
    reg_write(REG_ERR_STATUS, 32'hffff_ffff);
    reg_write(REG_IRQ_STATUS, 32'hffff_ffff);
    @(posedge clk);
    if (irq !== 1'b0) fail("irq_o high with every status bit cleared");
    saved = staged;

    // stream faults in one frame
    reg_write(REG_ERR_ENABLE, 32'h1 << ERR_CHIRP_SHORT | 32'h1 << ERR_CHIRP_LONG |
              32'h1 << ERR_SLOT_ERROR | 32'h1 << ERR_EXCESS_CHIRPS);
    fault_drop_tail[1%NUM_PORTS][g_xcvr[0].u_xcvr.fault_key(table_frame, 10)] = 6;
    fault_extra[0][g_xcvr[0].u_xcvr.fault_key(table_frame, 20)] = 3;
    fault_slot[(NUM_PORTS-1)][g_xcvr[0].u_xcvr.fault_key(table_frame, 30)] = 9;
    table_frame_sent(chirps + 2);
    table_done++;
    table_wait_done(1_500_000);
    table_expect(32'h1 << ERR_CHIRP_SHORT | 32'h1 << ERR_CHIRP_LONG | 32'h1 << ERR_SLOT_ERROR |
                 32'h1 << ERR_EXCESS_CHIRPS, FRAME_LIST_OVERFLOW, "stream faults");
    reg_read(REG_DROPPED_BEATS, value);
    if (value != 3) fail($sformatf("DROPPED_BEATS %0d, expected 3", value));
    reg_read(REG_EXCESS_CHIRPS, value);
    if (value != 2 * NUM_PORTS) begin
      fail($sformatf("EXCESS_CHIRPS %0d, expected %0d", value, 2 * NUM_PORTS));
    end

    // ADC saturation, and clips in the range and Doppler transforms with no scaling
    reg_write(REG_ERR_ENABLE, 32'h1 << ERR_ADC_SATURATION | 32'h1 << ERR_RANGE_OVERFLOW |
              32'h1 << ERR_DOPPLER_OVERFLOW);
    staged[1] = 32'h0;
    staged[2] = 32'h0;
    program_profile();
    scene.targets.push_back(saturating);
    table_frame_sent();
    void'(scene.targets.pop_back());
    table_done++;
    table_wait_done(1_500_000);
    table_expect(32'h1 << ERR_ADC_SATURATION | 32'h1 << ERR_RANGE_OVERFLOW |
                 32'h1 << ERR_DOPPLER_OVERFLOW,
                 32'h1 << ERR_ANGLE_OVERFLOW | 32'h1 << ERR_LIST_OVERFLOW, "saturation and clips");
    staged = saved;

    // AXI errors one at a time in the first planes of a frame, then its list overflow, every cell
    // being detected. The list closes only after the last plane, long after the last AXI error,
    // and its enable is set in between, so each ERROR has one cause. The memory model matches a
    // fault on every beat, and the plane fills read every byte that a snapshot reads. The snapshot
    // fault on cell (1, 31), the last kept detection, is therefore armed only after the plane 8
    // fault, when the fills of plane 1 are long done and the angle engine has not reached it.
    reg_write(REG_ERR_ENABLE, 32'h1 << ERR_AXI_ERROR);
    staged[5] = 32'd1 << 16;
    program_profile();
    fork
      table_frame_sent();
      begin
        addr_t targets[5];
        logic [1:0] responses[5] = '{
            RESP_SLVERR, RESP_DECERR, RESP_DECERR, RESP_SLVERR, RESP_DECERR
        };
        bit writes[5] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b1};
        int unsigned clients[5] = '{
            CLIENT_DOPPLER_READ,
            CLIENT_ANGLE_READ,
            CLIENT_DOPPLER_READ,
            CLIENT_DOPPLER_WRITE,
            CLIENT_DOPPLER_WRITE
        };
        targets[0] = CUBE_BASE[0] + addr_t'(plane) * 8;
        targets[1] = CUBE_BASE[0] + addr_t'(plane) + addr_t'(NUM_VCH * 4) * 31;
        targets[2] = CUBE_BASE[0] + addr_t'(plane) * 40;
        targets[3] = POWER_BASE[0] + addr_t'(4 << committed[0][7:4]) * 48;
        targets[4] = CUBE_BASE[0] + addr_t'(plane) * 56;
        for (int k = 0; k < 5; k++) begin
          logic [31:0] expected_info = 32'(responses[k]) | 32'(clients[k]) << 2 |
              32'(writes[k]) << 5;
          logic [31:0] count;
          logic [31:0] count_before;
          logic [31:0] info;
          logic [31:0] address;
          longint unsigned give_up = cycle + 2_000_000;
          reg_read(REG_AXI_ERR_COUNT, count_before);
          u_mem.inject_error(targets[k], targets[k], responses[k], !writes[k], writes[k]);
          do begin
            repeat (8) @(posedge clk);
            reg_read(REG_AXI_ERR_COUNT, count);
          end while (count == count_before && cycle < give_up);
          u_mem.clear_errors();
          if (count == count_before) begin
            fail($sformatf("no AXI error counted for the fault at %h", targets[k]));
            continue;
          end
          reg_read(REG_AXI_ERR_INFO, info);
          reg_read(REG_AXI_ERR_ADDR_LO, address);
          $display("tb_top: AXI error %0d at %h: count %0d, info %h, address %h", k, targets[k],
                   count - count_before, info, address);
          if (info != expected_info) begin
            fail($sformatf("AXI_ERR_INFO %h for the fault at %h, expected %h", info, targets[k],
                           expected_info));
          end
          if (address != targets[k][31:0]) begin
            fail($sformatf("AXI_ERR_ADDR_LO %h, expected %h", address, targets[k][31:0]));
          end
          table_expect(32'h1 << ERR_AXI_ERROR, 0,
                       $sformatf("AXI %s %s", writes[k] ? "write" : "read",
                                 responses[k] == RESP_SLVERR ? "SLVERR" : "DECERR"),
                       32'h1 << ERR_LIST_OVERFLOW | 32'h1 << ERR_ANGLE_OVERFLOW);
        end
        reg_write(REG_ERR_ENABLE, 32'h1 << ERR_LIST_OVERFLOW);
      end
    join
    table_done++;
    table_wait_done(1_500_000);
    // The frame's own axi_error flag reaches ERR_STATUS again when the frame closes
    table_expect(32'h1 << ERR_LIST_OVERFLOW, 32'h1 << ERR_ANGLE_OVERFLOW | 32'h1 << ERR_AXI_ERROR,
                 "list overflow");
    staged = saved;
    program_profile();

    // early frame start after three stream faults and a saturating target, the next frame good.
    // Only the flags of ingress may reach ERR_STATUS, so range_overflow must stay clear.
    reg_write(REG_ERR_ENABLE, 32'h1 << ERR_ABORT_EARLY_START);
    reg_read(REG_DROPPED_BEATS, beats_before);
    fault_drop_tail[1%NUM_PORTS][g_xcvr[0].u_xcvr.fault_key(table_frame, 10)] = 6;
    fault_extra[0][g_xcvr[0].u_xcvr.fault_key(table_frame, 20)] = 3;
    fault_slot[(NUM_PORTS-1)][g_xcvr[0].u_xcvr.fault_key(table_frame, 30)] = 9;
    scene.targets.push_back(saturating);
    table_frame_sent(100);
    void'(scene.targets.pop_back());
    table_frame_sent();
    table_done++;
    table_wait_done(1_500_000);
    table_expect(32'h1 << ERR_ABORT_EARLY_START | stream_flags | 32'h1 << ERR_ADC_SATURATION,
                 FRAME_LIST_OVERFLOW, "early frame start");
    reg_read(REG_DROPPED_BEATS, value);
    if (value != beats_before + 3) begin
      fail($sformatf("DROPPED_BEATS %0d after the early frame start, expected %0d", value,
                     beats_before + 3));
    end

    // chirp buffer overflow, the last port lagging beyond the skew limit. The faults on chirps 30
    // and 32 come long after the abort, so their beats are discarded and flag nothing.
    reg_write(REG_ERR_ENABLE, 32'h1 << ERR_ABORT_OVERFLOW);
    reg_read(REG_DROPPED_BEATS, beats_before);
    fault_extra[0][g_xcvr[0].u_xcvr.fault_key(table_frame, 30)] = 3;
    fault_drop_tail[1%NUM_PORTS][g_xcvr[0].u_xcvr.fault_key(table_frame, 32)] = 6;
    port_skew[NUM_PORTS-1] = limit + 96;
    table_frame_sent(40);
    port_skew[NUM_PORTS-1] = 0;
    wait_idle(1_000_000);
    table_expect(32'h1 << ERR_ABORT_OVERFLOW, 0, "chirp buffer overflow");
    reg_read(REG_DROPPED_BEATS, value);
    if (value != beats_before) begin
      fail($sformatf("DROPPED_BEATS %0d after the overflow abort, expected %0d", value,
                     beats_before));
    end

    // refused while disabled
    reg_write(REG_ERR_ENABLE, 32'h1 << ERR_DISABLED);
    disable_block();
    wait_idle(1_000_000);
    table_refused(2);
    table_expect(32'h1 << ERR_DISABLED, 0, "disabled");
    enable();
    reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_ERROR);

    // refused for an invalid profile, cfar_td 0
    reg_write(REG_ERR_ENABLE, 32'h1 << ERR_INVALID_CONFIG);
    staged[5] = cfar_word(1'b1, 1'b0, 1'b0, 0, 2, 0, 2);
    program_profile();
    table_refused(2);
    table_expect(32'h1 << ERR_INVALID_CONFIG, 0, "invalid profile");
    staged = saved;
    program_profile();

    // refused for want of a slot: the B response of the first frame's last write-back burst is
    // held, so its slot stays BACK while the second frame streams and the third asks. Only the
    // last burst is held, so that no other write queues behind it.
    reg_write(REG_ERR_ENABLE, 32'h1 << ERR_NO_FREE_SLOT);
    wait_idle(1_000_000);
    u_mem.hold_write(AXI_ID_W'(WR_DOPPLER), CUBE_BASE[0] + addr_t'(plane) * addr_t'(planes) - 512,
                     600_000);
    table_frame_sent();
    table_frame_sent();
    table_refused(2);
    table_expect(32'h1 << ERR_NO_FREE_SLOT, FRAME_LIST_OVERFLOW, "no free slot");
    u_mem.extra_write_latency_at.delete();
    table_done += 2;
    table_wait_done(2_000_000);

    // the enable gates ERROR alone: a disabled bit is recorded without an interrupt
    reg_write(REG_ERR_ENABLE, 32'h0);
    disable_block();
    wait_idle(1_000_000);
    table_refused(2);
    reg_read(REG_ERR_STATUS, value);
    if (!value[ERR_DISABLED]) fail($sformatf("ERR_STATUS %h without the disabled bit", value));
    reg_read(REG_IRQ_STATUS, value);
    if (value[IRQ_ERROR] || irq !== 1'b0) begin
      fail($sformatf("IRQ_STATUS %h, irq_o %b with ERR_ENABLE 0", value, irq));
    end
    reg_write(REG_ERR_STATUS, 32'hffff_ffff);
    reg_write(REG_ERR_ENABLE, ERR_ENABLE_RESET);

    // counters over the run
    reg_read(REG_FRAMES_DONE, value);
    if (value != table_done) fail($sformatf("FRAMES_DONE %0d, expected %0d", value, table_done));
    reg_read(REG_FRAMES_ABORTED, value);
    if (value != 2) fail($sformatf("FRAMES_ABORTED %0d, expected 2", value));
    reg_read(REG_FRAMES_DROPPED, value);
    if (value != refusals) fail($sformatf("FRAMES_DROPPED %0d, expected %0d", value, refusals));
    reg_read(REG_AXI_ERR_COUNT, value);
    if (value < 4) fail($sformatf("AXI_ERR_COUNT %0d, expected at least 4", value));
    $display("figure error table: bits raised and cleared %h", table_seen);
    if (u_mem.protocol_errors != 0) fail("AXI protocol errors");
  endtask

  // LIST OVERFLOW
  // One frame with more detections than the list holds. The angle engine takes about 512 cycles
  // for each kept detection, so the frame needs far longer than the default wait.
  task automatic run_list_overflow();
    logic [31:0] status;
    send_frame(0);
    finish(1, 1, 0, 4_000_000);
    reg_read(REG_ERR_STATUS, status);
    $fwrite(events_fd, "err_status %0d %08h\n", segment, status);
    if (!status[ERR_LIST_OVERFLOW]) fail($sformatf("ERR_STATUS %h without list_overflow", status));
  endtask

  // Scenarios of the feature tests, reached from the default branch of the scenario switch
  task automatic run_feature_scenario(string name);
    case (name)
      "cfar_edges": run_cfar_edges();
      "repair": run_repair();
      "abort_repair": run_abort_repair();
      "tdm": run_tdm();
      "counted": begin
        send_counted_frames(0, 2);
        finish(2, 1);
      end
      "ecc": run_ecc();
      "ecc_inject_past_word": run_ecc_past_word();
      "error_table": run_error_table();
      "list_overflow": run_list_overflow();
      default: $fatal(1, "TEST FAILED unknown scenario %s", name);
    endcase
  endtask
