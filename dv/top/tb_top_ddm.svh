  // DOPPLER-DIVISION MIMO
  localparam logic [NUM_TX-1:0] DDM_ALL_TX = '1;

  // Bands as one number, nibble k for transmitter k
  function automatic logic [47:0] band_list(int unsigned bands[NUM_TX]);
    logic [47:0] packed_bands = '0;
    for (int k = 0; k < NUM_TX; k++) packed_bands[4*k+:4] = 4'(bands[k]);
    return packed_bands;
  endfunction

  // Staged DDM profile on top of the default one. The Doppler CFAR window shrinks to fit F = 8.
  function automatic void stage_ddm(int unsigned range_log2, int unsigned loops_log2,
                                    int unsigned bands_log2, logic [NUM_TX-1:0] tx_enable,
                                    logic [47:0] bands);
    default_profile();
    staged[0] = 32'(range_log2) | 32'(loops_log2) << 4;
    staged[1] = (range_log2 > 7) ? 32'h1f : 32'h0f;
    staged[2] = (32'h1 << (loops_log2 - 3)) - 1;
    staged[5] = cfar_word(1'b1, 1'b0, 1'b0, 0, 1, 2, 2);
    staged[PROFILE_MIMO] = 32'h1 | 32'(bands_log2) << 4 | 32'd4 << 8 | 32'(tx_enable) << 16;
    staged[PROFILE_BAND0] = bands[31:0];
    staged[PROFILE_BAND0+1] = 32'(bands[47:32]);
  endfunction

  // Disabled transmitters take the grid cells of an enabled neighbour, below or above them, so a
  // disabled channel that was not skipped would overwrite or be overwritten.
  task automatic program_shared_map(int unsigned bank, logic [NUM_TX-1:0] tx_enable);
    for (int unsigned v = 0; v < NUM_VCH; v++) begin
      int unsigned k = v / NUM_RX;
      int unsigned source = v;
      if (!tx_enable[k]) begin
        for (int unsigned step = 1; step < NUM_TX; step++) begin
          int unsigned below = (k + NUM_TX - step) % NUM_TX;
          int unsigned above = (k + step) % NUM_TX;
          int unsigned first = (k % 2 == 0) ? below : above;
          int unsigned second = (k % 2 == 0) ? above : below;
          if (tx_enable[first]) begin
            source = first * NUM_RX + v % NUM_RX;
            break;
          end
          if (tx_enable[second]) begin
            source = second * NUM_RX + v % NUM_RX;
            break;
          end
        end
      end
      reg_write(TABLE_CHANNEL_MAP + 16'(bank * 'h400 + 4 * v),
                32'h8000 | 32'(array_row(source)) << 8 | 32'(array_column(source)));
    end
  endtask

  // DISABLED TRANSMITTERS
  // M = 8 at L = 64, then M = 4 at L = 32 from table bank 1. The disabled transmitters carry
  // bands that would fill the empty bands and share grid cells with enabled ones.
  task automatic run_ddm_disabled_tx();
    logic [NUM_TX-1:0] enable_m8 = 12'b0101_0010_1101;  // 0, 2, 3, 5, 8, 10
    logic [NUM_TX-1:0] enable_m4 = 12'b1000_0101_0000;  // 4, 6, 11
    int unsigned bands_m8[NUM_TX] = '{2, 3, 5, 0, 6, 7, 3, 6, 1, 3, 4, 6};
    int unsigned bands_m4[NUM_TX] = '{2, 0, 2, 1, 1, 2, 3, 2, 2, 1, 2, 0};

    stage_ddm(7, 6, 3, enable_m8, band_list(bands_m8));
    program_tables(0, 7, 6);
    program_shared_map(0, enable_m8);
    program_profile();
    send_frame(0);

    stage_ddm(7, 5, 2, enable_m4, band_list(bands_m4));
    staged[8] = 32'hf;
    program_tables(1, 7, 5);
    program_shared_map(1, enable_m4);
    program_profile();
    send_frame(1);
    finish(2, 1);
  endtask

  // ALTERNATING MODES
  // TDM, DDM and TDM frames, each committed and requested once the angle engine has started on
  // the frame before, with N and L changed each time. +compress compresses all three.
  task automatic stage_alternate_profile(int frame, bit compress);
    case (frame)
      0: default_profile();
      1: begin
        stage_ddm(8, 7, 4, DDM_ALL_TX, 48'hba98_7654_3210);
        staged[4] = 32'd6;
        staged[8] = 32'hf;
      end
      default: begin
        default_profile();
        staged[0] = 32'h67;  // N 128, L 64
        staged[2] = 32'h07;
      end
    endcase
    staged[0][PROFILE_COMPRESS_BIT] = compress;
  endtask

  task automatic run_ddm_alternate();
    bit compress = committed[0][PROFILE_COMPRESS_BIT];
    logic [31:0] beats;
    logic [31:0] active;
    overlap_monitor = 1'b1;
    program_tables(1, 8, 7);
    stage_alternate_profile(0, compress);
    program_profile();
    send_overlap_frame(0);
    for (int f = 1; f < OVERLAP_FRAMES; f++) begin
      if (f == 2) begin
        wait_frames(1, 2_000_000);
        program_tables(0, 7, 6);
      end
      wait_snapshots(f - 1, 1_000_000);
      stage_alternate_profile(f, compress);
      program_profile();
      send_overlap_frame(f);
    end
    finish(OVERLAP_FRAMES, 1);

    for (int f = 0; f < OVERLAP_FRAMES; f++) begin
      automatic activity_t frame = activity[f];
      $display("figure timeline frame %0d slot %0d %s N %0d L %0d: granted %0d, %s, %s", f,
               frame.slot, frame_ddm(f) ? "DDM" : "TDM", 1 << frame_shape[f][3:0],
               1 << frame_shape[f][7:4], frame.request, $sformatf(
               "cube %0d to %0d, first fill %0d", frame.cube_first, frame.cube_last,
               frame.fill_first), $sformatf(
               "snapshot beats %0d from %0d to %0d", frame.snapshot_beats, frame.snapshot_first,
               frame.snapshot_last));
    end
    for (int f = 0; f + 1 < OVERLAP_FRAMES; f++) check_overlap(f);

    // A DDM run is filled whole before its write-back, so the read split holds as in TDM
    read_mem_counters(CLIENT_DOPPLER_READ, beats, active);
    if (beats != fill_beats_total) begin
      fail($sformatf("MEM_BEATS[3] %0d, plane-fill beats at the port %0d", beats,
                     fill_beats_total));
    end
    read_mem_counters(CLIENT_ANGLE_READ, beats, active);
    if (beats != snapshot_beats_total) begin
      fail($sformatf("MEM_BEATS[4] %0d, snapshot beats at the port %0d", beats,
                     snapshot_beats_total));
    end
  endtask

  // REFUSED PROFILES
  // Each DDM rule is broken alone once. The frame must be refused as an invalid profile, counted
  // and flagged, and a good DDM frame follows each refusal.
  int unsigned ddm_good_frames = 0;
  logic [31:0] ddm_cube_size = CUBE_SIZE;
  logic [31:0] ddm_power_size = POWER_SIZE;

  // Regions take writes only with ENABLE clear and the block idle
  task automatic set_region_sizes(logic [31:0] cube_size, logic [31:0] power_size);
    disable_block();
    wait_idle(1_000_000);
    reg_write(REG_CUBE_SIZE, cube_size);
    reg_write(REG_POWER_SIZE, power_size);
    enable();
    ddm_cube_size  = cube_size;
    ddm_power_size = power_size;
  endtask

  task automatic ddm_good_frame();
    stage_ddm(7, 6, 3, 12'b0000_0011_1111, 48'h6_4321_0);
    program_profile();
    send_frame(ddm_good_frames);
    ddm_good_frames++;
    wait_frames(ddm_good_frames, 1_500_000);
  endtask

  task automatic ddm_refusal(string rule);
    logic [31:0] value;
    int unsigned interrupts = dropped_interrupts;
    longint unsigned limit = cycle + 200_000;
    program_profile();
    $fwrite(events_fd, "refuse_invalid %0d %0d %s %08h %08h\n", segment, requests, rule,
            ddm_cube_size, ddm_power_size);
    refuse_next = 1'b1;
    send_frame(ddm_good_frames, 2);
    while (dropped_interrupts == interrupts && cycle < limit) @(posedge clk);
    reg_read(REG_ERR_STATUS, value);
    $display("tb_top: rule %s, ERR_STATUS %h", rule, value);
    if (dropped_interrupts == interrupts) fail($sformatf("%s: no FRAME_DROPPED interrupt", rule));
    if (!value[ERR_INVALID_CONFIG]) begin
      fail($sformatf("%s: ERR_STATUS %h without invalid_config", rule, value));
    end
    reg_write(REG_ERR_STATUS, value);
    reg_read(REG_FRAMES_DROPPED, value);
    if (value != refusals) fail($sformatf("%s: FRAMES_DROPPED %0d, expected %0d", rule, value,
                                          refusals));
  endtask

  task automatic run_ddm_refused();
    int unsigned cube_fit = (NUM_RX * 4) << (7 + 6);

    program_tables(0, 7, 6);
    program_tables(1, 8, 8);
    ddm_good_frame();

    // band count below 4, and above 16 at L = 256 so that F stays 8
    stage_ddm(7, 6, 1, 12'b0001, 48'h0);
    ddm_refusal("bands_below_4");
    ddm_good_frame();
    stage_ddm(7, 8, 5, 12'b0011_1111, 48'h54_3210);
    staged[8] = 32'hf;
    ddm_refusal("bands_above_16");
    ddm_good_frame();

    // F = 4, with a CFAR window that fits it
    stage_ddm(7, 5, 3, 12'b0011_1111, 48'h64_3210);
    staged[5] = cfar_word(1'b1, 1'b0, 1'b0, 0, 0, 1, 2);
    ddm_refusal("fold_below_8");
    ddm_good_frame();

    // enabled bands: one at M or above, two alike, none empty
    stage_ddm(7, 5, 2, 12'b0111, 48'h5_10);
    ddm_refusal("band_not_below_m");
    ddm_good_frame();
    stage_ddm(7, 6, 3, 12'b1111_0000_0000, 48'h2532_0000_0000);
    ddm_refusal("bands_not_distinct");
    ddm_good_frame();
    stage_ddm(7, 5, 2, 12'b1111, 48'h3210);
    ddm_refusal("no_empty_band");
    ddm_good_frame();

    // rotation rule: empty bands 0 and 2 of M = 4, and no transmitter enabled
    stage_ddm(7, 5, 2, 12'b1000_0001_0000, 48'h1000_0003_0000);
    ddm_refusal("empty_mask_rotates");
    ddm_good_frame();
    stage_ddm(7, 6, 3, 12'b0, 48'h0);
    ddm_refusal("no_transmitter");
    ddm_good_frame();

    // Doppler CFAR window of 9 cells in a row of F = 8, which L = 64 would take
    stage_ddm(7, 6, 3, 12'b0011_1111, 48'h64_3210);
    staged[5] = cfar_word(1'b1, 1'b0, 1'b0, 0, 2, 2, 2);
    ddm_refusal("cfar_window_over_f");
    ddm_good_frame();

    // regions: a cube one page short, then the exact DDM sizes, which a TDM frame would exceed
    set_region_sizes(cube_fit - 4096, POWER_SIZE);
    stage_ddm(7, 6, 3, 12'b0000_0011_1111, 48'h6_4321_0);
    ddm_refusal("cube_region");
    set_region_sizes(CUBE_SIZE, 32'd4096);
    stage_ddm(8, 6, 3, 12'b0000_0011_1111, 48'h6_4321_0);
    staged[8] = 32'h1;  // range window of N = 256 from bank 1
    ddm_refusal("power_region");
    set_region_sizes(cube_fit, 32'd4096);
    ddm_good_frame();
    set_region_sizes(CUBE_SIZE, POWER_SIZE);
    finish(ddm_good_frames, refusals);
  endtask

  // STREAM FAULTS
  // Frame 0 gets slot 3 on chirp 20 of port 0 and loses the last 10 beats of chirp 40 on the last
  // port. Frame 1 is clean.
  task automatic run_ddm_stream_faults();
    fault_slot[0][g_xcvr[0].u_xcvr.fault_key(0, 20)] = 3;
    fault_drop_tail[NUM_PORTS-1][g_xcvr[0].u_xcvr.fault_key(0, 40)] = 10;
    send_frame(0);
    repeat (6000) @(negedge clk);
    send_frame(1);
    finish(2, 1);
  endtask

  // THREE PROFILES IN ONE RUN
  // M = 16 at L = 128, M = 8 at L = 64 and M = 4 at L = 32, all at N = 128. Frame 1 takes every
  // table from bank 1, and bank 0 is written again for frame 2 once frame 0 is done, so each
  // request gets a tables mark. With every_cell all CFAR tests are off, so every cell is a
  // detection and each frame has N * F = 1,024 of them. +compress compresses all three.
  localparam logic [NUM_TX-1:0] DDM_M8_TX = 12'hb69;  // 0, 3, 5, 6, 8, 9, 11, band 5 empty
  localparam logic [47:0] DDM_M8_BANDS = 48'h2573_5160_0554;
  localparam logic [NUM_TX-1:0] DDM_M4_TX = 12'h482;  // 1, 7, 10, band 1 empty
  localparam logic [47:0] DDM_M4_BANDS = 48'h1301_0101_0121;
  localparam int unsigned DDM_PROFILES = 3;

  function automatic void stage_ddm_profile(int frame, bit compress, bit every_cell);
    case (frame)
      0: stage_ddm(7, 7, 4, DDM_ALL_TX, 48'hba98_7654_3210);
      1: begin
        stage_ddm(7, 6, 3, DDM_M8_TX, DDM_M8_BANDS);
        staged[8] = 32'hf;
      end
      default: stage_ddm(7, 5, 2, DDM_M4_TX, DDM_M4_BANDS);
    endcase
    staged[0][PROFILE_COMPRESS_BIT] = compress;
    if (every_cell) staged[5] = cfar_word(1'b0, 1'b0, 1'b0, 0, 0, 1, 0);
  endfunction

  task automatic send_marked_frame(int frame);
    $fwrite(regs_fd, "# tables %0d %0d\n", segment, requests);
    send_frame(frame);
  endtask

  task automatic run_ddm_profiles(bit every_cell);
    bit compress = committed[0][PROFILE_COMPRESS_BIT];
    logic [31:0] status;
    program_tables(0, 7, 7);
    program_tables(1, 7, 6);
    for (int f = 0; f < DDM_PROFILES; f++) begin
      if (f == 2) begin
        wait_frames(1, 2_000_000);
        program_tables(0, 7, 5);
      end
      stage_ddm_profile(f, compress, every_cell);
      program_profile();
      send_marked_frame(f);
    end
    finish(DDM_PROFILES, 1);

    if (every_cell) begin
      reg_read(REG_ERR_STATUS, status);
      $fwrite(events_fd, "err_status %0d %08h\n", segment, status);
      if (!status[ERR_LIST_OVERFLOW]) begin
        fail($sformatf("ERR_STATUS %h without list_overflow", status));
      end
    end
  endtask

  // CFAR AT THE RANGE EDGES
  // Frame 0 has the widest window (Gr 4, Tr 16, GO in Doppler with Gd 2 and Td 4), which needs
  // F = 16, so it runs M = 8 at L = 128. Frame 1 has the narrowest (Gr 0, Tr 1, SO) at M = 4 and
  // L = 32 from bank 1. Range and local-peak tests are on in both.
  task automatic run_ddm_cfar_edges();
    program_tables(0, 7, 7);
    program_tables(1, 7, 5);

    stage_ddm(7, 7, 3, DDM_M8_TX, DDM_M8_BANDS);
    staged[5] = cfar_word(1'b1, 1'b1, 1'b1, 1, 2, 4, 4);
    staged[6] = 32'd16 | 32'd24 << 8;
    staged[7] = 32'd200 | 32'd1024 << 16;
    program_profile();
    send_frame(0);

    stage_ddm(7, 5, 2, DDM_M4_TX, DDM_M4_BANDS);
    staged[5] = cfar_word(1'b1, 1'b1, 1'b1, 2, 1, 2, 0);
    staged[6] = 32'd1 | 32'd2 << 8;
    staged[7] = 32'd800 | 32'd768 << 16;
    staged[8] = 32'hf;
    program_profile();
    send_frame(1);
    finish(2, 1);
  endtask

  // RESET IN THE DOPPLER PHASE
  // Block and memory are reset together once half of the frame's write-back bursts have been
  // issued, half a cycle after a plane-fill beat that is not the last of its burst, while a
  // Doppler write waits for its B response. Two good frames follow.
  //
  // A DDM snapshot can be a 16-beat burst on a 512-byte step, as a fill is. The angle engine reads
  // only planes below the watermark, which are all written back, while a run is filled whole before
  // any of it is written back, so a cube read at or above the end of the highest write-back burst
  // of its slot is a fill and any other cube read is a snapshot.
  localparam int unsigned DDM_RESET_B_DELAY = 400;  // Doppler B responses held, so some are owed

  bit          ddm_reset_armed = 1'b0;
  bit          ddm_reset_hit = 1'b0;
  int unsigned ddm_reset_bursts = 0;  // write-back bursts to pass before the reset
  addr_t       ddm_write_back_end[2] = '{default: '0};  // end of the highest write-back burst
  int unsigned ddm_write_back_seen = 0;
  int unsigned ddm_doppler_aw = 0;  // write-back and power rows
  int unsigned ddm_doppler_b = 0;
  int unsigned ddm_fill_left[NUM_AXI_IDS];
  int unsigned ddm_snapshot_left[NUM_AXI_IDS];
  int unsigned ddm_fill_bursts = 0;
  int unsigned ddm_snapshot_bursts = 0;
  int unsigned reset_ddm_fill_beats = 0;
  int unsigned reset_ddm_snapshot_beats = 0;
  int unsigned reset_ddm_b_owed = 0;

  function automatic int unsigned open_beats(int unsigned left[NUM_AXI_IDS]);
    int unsigned count = 0;
    for (int t = 0; t < NUM_AXI_IDS; t++) count += left[t];
    return count;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_AXI_IDS; t++) begin
        ddm_fill_left[t] = 0;
        ddm_snapshot_left[t] = 0;
      end
      ddm_doppler_aw = 0;
      ddm_doppler_b  = 0;
    end else begin
      if (awvalid && awready && awid == AXI_ID_W'(WR_CUBE)) begin
        automatic int slot = cube_slot_of(awaddr);
        if (slot >= 0) ddm_write_back_end[slot] = CUBE_BASE[slot];
      end
      if (awvalid && awready && awid == AXI_ID_W'(WR_DOPPLER)) begin
        automatic int slot = cube_slot_of(awaddr);
        automatic addr_t burst_end = awaddr + (addr_t'(awlen) + 1) * 32;
        ddm_doppler_aw++;
        if (slot >= 0) begin
          ddm_write_back_seen++;
          if (burst_end > ddm_write_back_end[slot]) ddm_write_back_end[slot] = burst_end;
        end
      end
      if (bvalid && bready && bid == AXI_ID_W'(WR_DOPPLER)) ddm_doppler_b++;

      if (arvalid && arready) begin
        automatic int slot = cube_slot_of(araddr);
        automatic bit fill = slot >= 0 && araddr >= ddm_write_back_end[slot];
        ddm_fill_left[arid] = fill ? int'(arlen) + 1 : 0;
        ddm_snapshot_left[arid] = (slot >= 0 && !fill) ? int'(arlen) + 1 : 0;
        if (fill) ddm_fill_bursts++;
        else if (slot >= 0) ddm_snapshot_bursts++;
      end
      if (rvalid && rready) begin
        if (ddm_snapshot_left[rid] != 0) ddm_snapshot_left[rid]--;
        if (ddm_fill_left[rid] != 0) begin
          ddm_fill_left[rid]--;
          if (ddm_reset_armed && ddm_fill_left[rid] != 0 &&
              ddm_write_back_seen >= ddm_reset_bursts && ddm_doppler_aw != ddm_doppler_b) begin
            ddm_reset_hit = 1'b1;
          end
        end
      end
    end
  end

  always @(negedge rst_n) begin
    reset_ddm_fill_beats = open_beats(ddm_fill_left);
    reset_ddm_snapshot_beats = open_beats(ddm_snapshot_left);
    reset_ddm_b_owed = ddm_doppler_aw - ddm_doppler_b;
  end

  task automatic run_ddm_reset_doppler();
    int unsigned plane = (NUM_RX * (committed[0][PROFILE_COMPRESS_BIT] ? 2 : 4)) <<
        committed[0][7:4];
    int unsigned write_back_bursts = (plane << committed[0][3:0]) / 512;
    longint unsigned limit;
    if (!committed[PROFILE_MIMO][0]) $fatal(1, "TEST FAILED scenario %s needs +ddm", scenario);
    ddm_reset_bursts = write_back_bursts / 2;
    ddm_write_back_seen = 0;
    ddm_fill_bursts = 0;
    ddm_snapshot_bursts = 0;
    u_mem.extra_write_latency[WR_DOPPLER] = DDM_RESET_B_DELAY;
    ddm_reset_armed = 1'b1;
    fork
      send_frame(0);
      begin
        limit = cycle + 1_500_000;
        wait (ddm_reset_hit || cycle >= limit);
        if (!ddm_reset_hit) begin
          reset_point_missed("no plane fill in the second half of the write-back");
        end
        reset_block(1'b1, 5);
        ddm_reset_armed = 1'b0;
        u_mem.extra_write_latency[WR_DOPPLER] = 0;
      end
    join
    if (reset_ddm_fill_beats == 0 || reset_ddm_b_owed == 0) begin
      reset_point_missed("no plane-fill data or Doppler B response owed at the reset");
    end
    note_reset_point("ddm_doppler", $sformatf(
                     "%0d of %0d write-back bursts issued, %0d Doppler bursts %s, %s",
                     ddm_write_back_seen, write_back_bursts, reset_ddm_b_owed,
                     "without B response", $sformatf(
                     "%0d plane-fill and %0d snapshot beats still to return, %0d fill and %0d %s",
                     reset_ddm_fill_beats, reset_ddm_snapshot_beats, ddm_fill_bursts,
                     ddm_snapshot_bursts, "snapshot bursts issued")));
    leave_reset(1'b1);
    restart_block();
    send_good_frames(0, 2);
    finish(2, 1);
  endtask
