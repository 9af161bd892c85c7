module tb_doppler;
  import sgr_pkg::*;

  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned MAX_FRAMES = 8;
  localparam int unsigned READ_TAGS = DOPPLER_TAGS;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  frame_ctx_t  [       1:0] ctx;
  logic                     frame_valid;
  logic                     frame_ready;
  logic                     frame_slot;
  logic                     rd_req_valid;
  logic                     rd_req_ready;
  rd_req_t                  rd_req;
  logic                     rd_resp_valid;
  rd_resp_t                 rd_resp;
  logic                     wr_req_valid;
  logic                     wr_req_ready;
  wr_req_t                  wr_req;
  beat_t                    wr_data;
  strb_t                    wr_strb;
  logic                     wr_data_pop;
  logic                     wr_done;
  logic                     wr_err;
  logic                     dwin_rd_en;
  logic                     dwin_bank;
  logic        [LOOP_W-1:0] dwin_addr;
  logic        [      15:0] dwin_data;
  logic                     pow_valid;
  logic                     pow_ready;
  power_beat_t              pow;
  logic                     wm_valid;
  logic                     wm_slot;
  logic        [ RANGE_W:0] wm_count;
  logic                     err_valid;
  logic                     err_slot;
  err_flags_t               err_flags;
  ecc_inject_t              ecc_inject;
  ecc_event_t               ecc_event;

  sgr_doppler u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .ctx_i          (ctx),
    .frame_valid_i  (frame_valid),
    .frame_ready_o  (frame_ready),
    .frame_slot_i   (frame_slot),
    .rd_req_valid_o (rd_req_valid),
    .rd_req_ready_i (rd_req_ready),
    .rd_req_o       (rd_req),
    .rd_resp_valid_i(rd_resp_valid),
    .rd_resp_i      (rd_resp),
    .wr_req_valid_o (wr_req_valid),
    .wr_req_ready_i (wr_req_ready),
    .wr_req_o       (wr_req),
    .wr_data_o      (wr_data),
    .wr_strb_o      (wr_strb),
    .wr_data_pop_i  (wr_data_pop),
    .wr_done_i      (wr_done),
    .wr_err_i       (wr_err),
    .dwin_rd_en_o   (dwin_rd_en),
    .dwin_bank_o    (dwin_bank),
    .dwin_addr_o    (dwin_addr),
    .dwin_data_i    (dwin_data),
    .pow_valid_o    (pow_valid),
    .pow_ready_i    (pow_ready),
    .pow_o          (pow),
    .wm_valid_o     (wm_valid),
    .wm_slot_o      (wm_slot),
    .wm_count_o     (wm_count),
    .err_valid_o    (err_valid),
    .err_slot_o     (err_slot),
    .err_flags_o    (err_flags),
    .ecc_inject_i   (ecc_inject),
    .ecc_event_o    (ecc_event)
  );

  // SETTINGS
  string vectors;
  int unsigned seed = 1;
  int unsigned rd_lat_min = 20;
  int unsigned rd_lat_max = 80;
  int unsigned wr_lat_min = 10;
  int unsigned wr_lat_max = 60;
  int unsigned stall_pct = 10;  // request and data stalls on the memory side
  int unsigned cfar_stall_pct = 30;
  int unsigned cfar_hold = 0;  // cycles with CFAR stalled after the first cell
  int unsigned perf_pct = 0;  // allowed excess over L * NUM_VCH / 4 cycles per plane
  int unsigned max_cycles = 3_000_000;
  int unsigned reset_at = 0;  // cycle of a reset in mid-traffic
  bit inject_err = 1'b0;
  bit ecc_single_all = 1'b0;  // one flipped bit in every plane buffer word written
  bit ecc_double_first = 1'b0;  // two flipped check bits in the first word written
  int unsigned ecc_shots = 0;  // single shots into random code bits after the double error
  bit cfar_hold_blocks = 1'b0;  // the hold must stop the first frame short of its last plane
  int unsigned min_read_run = 0;  // longest run of back-to-back read beats must reach this
  bit wb_full_rate = 1'b0;  // every DDM write-back reads one beat per cycle but for power beats
  int errors = 0;

  // FRAMES AND MEMORY
  int num_frames = 0;
  int unsigned f_slot[MAX_FRAMES];
  int unsigned f_nlog2[MAX_FRAMES];
  int unsigned f_llog2[MAX_FRAMES];
  int unsigned f_scale[MAX_FRAMES];
  int unsigned f_shift[MAX_FRAMES];
  int unsigned f_bank[MAX_FRAMES];
  longint unsigned f_cube[MAX_FRAMES];
  longint unsigned f_power[MAX_FRAMES];
  bit f_ovf[MAX_FRAMES];
  bit f_tdm_en[MAX_FRAMES];
  int unsigned f_tdm_step[MAX_FRAMES];
  bit f_axi[MAX_FRAMES];  // an error response was injected
  bit f_compress[MAX_FRAMES];
  bit f_format[MAX_FRAMES];  // an input block has an exponent over 9
  bit f_ddm[MAX_FRAMES];
  int unsigned f_bands[MAX_FRAMES];  // log2 of M

  beat_t mem[longint unsigned];
  beat_t expect_mem[longint unsigned];
  logic [15:0] dwin_table[2][LOOPS_MAX];

  function automatic longint unsigned frame_planes(int f);
    return longint'(1) << f_nlog2[f];
  endfunction

  function automatic longint unsigned frame_loops(int f);
    return longint'(1) << f_llog2[f];
  endfunction

  function automatic longint unsigned plane_bytes(int f);
    return frame_loops(f) * (f_ddm[f] ? NUM_RX : NUM_VCH) * (f_compress[f] ? 2 : 4);
  endfunction

  // Power row cells, F = L / M in a DDM frame
  function automatic longint unsigned row_cells(int f);
    return frame_loops(f) >> (f_ddm[f] ? f_bands[f] : 0);
  endfunction

  function automatic int unsigned urand(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic fail(string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
    if (errors >= 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endtask

  task automatic load_vectors();
    int fd;
    int count;
    longint unsigned addr;
    beat_t data;
    int unsigned number, slot, nlog2, llog2, scale, shift, bank, ovf, tdm_en, tdm_step;
    int unsigned compress, format_error, ddm, bands;
    longint unsigned cube, power;
    logic [15:0] coef;

    fd = $fopen({vectors, "/frames.txt"}, "r");
    if (fd == 0) $fatal(1, "no frames.txt in %s", vectors);
    while ($fscanf(
        fd,
        "%d %d %d %d %d %d %d %h %h %d %d %d %d %d %d %d\n",
        number,
        slot,
        nlog2,
        llog2,
        scale,
        shift,
        bank,
        cube,
        power,
        ovf,
        tdm_en,
        tdm_step,
        compress,
        format_error,
        ddm,
        bands
    ) == 16) begin
      f_slot[num_frames]  = slot;
      f_nlog2[num_frames] = nlog2;
      f_llog2[num_frames] = llog2;
      f_scale[num_frames] = scale;
      f_shift[num_frames] = shift;
      f_bank[num_frames]  = bank;
      f_cube[num_frames]  = cube;
      f_power[num_frames] = power;
      f_ovf[num_frames]   = ovf[0];
      f_tdm_en[num_frames] = tdm_en[0];
      f_tdm_step[num_frames] = tdm_step;
      f_axi[num_frames]   = 1'b0;
      f_compress[num_frames] = compress[0];
      f_format[num_frames] = format_error[0];
      f_ddm[num_frames] = ddm[0];
      f_bands[num_frames] = bands;
      num_frames++;
    end
    $fclose(fd);

    fd = $fopen({vectors, "/mem_in.txt"}, "r");
    if (fd == 0) $fatal(1, "no mem_in.txt");
    while ($fscanf(fd, "%h %h\n", addr, data) == 2) mem[addr] = data;
    $fclose(fd);

    fd = $fopen({vectors, "/mem_exp.txt"}, "r");
    if (fd == 0) $fatal(1, "no mem_exp.txt");
    while ($fscanf(fd, "%h %h\n", addr, data) == 2) expect_mem[addr] = data;
    $fclose(fd);

    fd = $fopen({vectors, "/dwin.txt"}, "r");
    if (fd == 0) $fatal(1, "no dwin.txt");
    count = 0;
    while ($fscanf(
        fd, "%h\n", coef
    ) == 1 && count < 2 * LOOPS_MAX) begin
      dwin_table[count/LOOPS_MAX][count%LOOPS_MAX] = coef;
      count++;
    end
    $fclose(fd);
    $display("loaded %0d frames, %0d input beats, %0d expected beats", num_frames, mem.num(),
             expect_mem.num());
  endtask

  // Frame of a beat address, -1 outside every region; kind 0 cube, 1 power
  function automatic int region(longint unsigned beat_addr, output int kind,
                                output longint unsigned index);
    longint unsigned byte_addr;
    byte_addr = beat_addr * BEAT_BYTES;
    for (int f = 0; f < num_frames; f++) begin
      if (byte_addr >= f_cube[f] && byte_addr < f_cube[f] + frame_planes(f) * plane_bytes(f)) begin
        kind  = 0;
        index = (byte_addr - f_cube[f]) / plane_bytes(f);
        return f;
      end
      if (byte_addr >= f_power[f] && byte_addr < f_power[f] + frame_planes(f) * row_cells(f) * 4)
      begin
        kind  = 1;
        index = (byte_addr - f_power[f]) / (row_cells(f) * 4);
        return f;
      end
    end
    kind  = -1;
    index = 0;
    return -1;
  endfunction

  // SEQUENCER MODEL
  int slot_frame[2] = '{-1, -1};
  int next_frame = 0;
  bit frame_complete[MAX_FRAMES];
  bit cells_complete[MAX_FRAMES];
  longint unsigned frame_start_cycle[MAX_FRAMES];
  longint unsigned frame_end_cycle[MAX_FRAMES];

  // A slot is offered again only when its last frame is Doppler-complete and
  // CFAR has taken all of its cells, as the frame sequencer would.
  task automatic offer(int f);
    int unsigned s;
    s = f_slot[f];
    slot_frame[s] = f;
    ctx[s].prof.n_log2 <= NLOG2_W'(f_nlog2[f]);
    ctx[s].prof.l_log2 <= NLOG2_W'(f_llog2[f]);
    ctx[s].prof.doppler_scale <= 8'(f_scale[f]);
    ctx[s].prof.power_shift <= 5'(f_shift[f]);
    ctx[s].prof.dwin_bank <= f_bank[f][0];
    ctx[s].prof.tdm_en <= f_tdm_en[f];
    ctx[s].prof.tdm_step <= 16'(f_tdm_step[f]);
    ctx[s].prof.compress <= f_compress[f];
    ctx[s].prof.mimo <= f_ddm[f] ? MIMO_DDM : MIMO_TDM;
    ctx[s].prof.ddm_bands <= 3'(f_bands[f]);
    ctx[s].frame <= FRAME_W'(f + 16'h100);
    ctx[s].cube_base <= addr_t'(f_cube[f]);
    ctx[s].power_base <= addr_t'(f_power[f]);
    frame_valid <= 1'b1;
    frame_slot <= s[0];
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (frame_valid && frame_ready) begin
        frame_start_cycle[next_frame] = cycle;
        next_frame++;
        frame_valid <= 1'b0;
      end else if (!frame_valid && next_frame < num_frames) begin
        int held;
        held = slot_frame[f_slot[next_frame]];
        if (held < 0 || (frame_complete[held] && cells_complete[held])) offer(next_frame);
      end
    end
  end

  // DOPPLER WINDOW TABLE
  always @(posedge clk) begin
    if (dwin_rd_en) dwin_data <= dwin_table[dwin_bank][dwin_addr];
  end

  // READ RESPONDER
  typedef struct {
    longint unsigned beat_addr;
    int unsigned     dest;
    int unsigned     beats;
    int unsigned     sent;
    longint unsigned due;
  } read_burst_t;

  read_burst_t reads                [$];
  longint unsigned rd_resp_addr_q;
  bit          read_count           [longint unsigned];
  bit          write_count          [longint unsigned];
  int          input_beats = 0;
  int          read_beats_total = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      rd_resp_valid <= 1'b0;

      if (rd_req_valid && rd_req_ready) begin
        read_burst_t burst;
        int kind, f;
        longint unsigned index;
        f = region(rd_req.addr / BEAT_BYTES, kind, index);
        if (rd_req.len != BURST_LEN_W'(MAX_BURST - 1)) fail($sformatf("read len %0d", rd_req.len));
        if (rd_req.addr % (MAX_BURST * BEAT_BYTES) != 0)
          fail($sformatf("read addr %h", rd_req.addr));
        if (f < 0 || kind != 0) fail($sformatf("read outside a cube at %h", rd_req.addr));
        else if (!frame_start_cycle[f])
          fail($sformatf("read of frame %0d before it was handed over", f));
        burst.beat_addr = rd_req.addr / BEAT_BYTES;
        burst.dest = rd_req.dest;
        burst.beats = rd_req.len + 1;
        burst.sent = 0;
        burst.due = cycle + urand(rd_lat_min, rd_lat_max);
        reads.push_back(burst);
      end

      // Beats of every due burst are mixed at random, one beat per cycle.
      if (reads.size() != 0) begin
        int due_list[$];
        due_list.delete();
        for (int k = 0; k < reads.size(); k++) if (reads[k].due <= cycle) due_list.push_back(k);
        if (due_list.size() != 0 && chance(100 - stall_pct)) begin
          int k;
          longint unsigned addr;
          k = due_list[$urandom%due_list.size()];
          addr = reads[k].beat_addr + reads[k].sent;
          if (!mem.exists(addr)) begin
            fail($sformatf("read of unwritten beat %h", addr * BEAT_BYTES));
            rd_resp.data <= '0;
          end else begin
            rd_resp.data <= mem[addr];
            if (read_count.exists(addr)) fail($sformatf("beat %h read twice", addr * BEAT_BYTES));
            read_count[addr] = 1;
          end
          rd_resp_addr_q <= addr;
          rd_resp.dest <= DEST_W'(reads[k].dest + reads[k].sent);
          rd_resp.err  <= 1'b0;
          if (inject_err && read_beats_total == 37) begin
            int kind;
            longint unsigned index;
            int f;
            f = region(addr, kind, index);
            if (f >= 0) f_axi[f] = 1'b1;
            rd_resp.err <= 1'b1;
          end
          rd_resp_valid <= 1'b1;
          read_beats_total++;
          reads[k].sent++;
          if (reads[k].sent == reads[k].beats) reads.delete(k);
        end
      end

      rd_req_ready <= (reads.size() + ((rd_req_valid && rd_req_ready) ? 1 : 0) < READ_TAGS) &&
          chance(
          100 - stall_pct
      );
    end else begin
      rd_resp_valid <= 1'b0;
      rd_req_ready  <= 1'b0;
    end
  end

  // READ BEATS TAKEN
  // The read client has no ready, so every beat must reach the plane buffer
  // in the next cycle, a block as one write of four words.
  logic rd_resp_valid_q = 1'b0;
  int unsigned read_run = 0;
  int unsigned longest_read_run = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.fill_wr_en !== rd_resp_valid_q) fail("read beat not written into the plane buffer");
      rd_resp_valid_q <= rd_resp_valid;
      read_run = rd_resp_valid ? read_run + 1 : 0;
      if (read_run > longest_read_run) longest_read_run = read_run;
    end else begin
      rd_resp_valid_q <= 1'b0;
      read_run = 0;
    end
  end

  // WRITE RESPONDER
  typedef struct {
    longint unsigned beat_addr;
    int unsigned     beats;
    int unsigned     popped;
  } write_burst_t;

  typedef struct {
    longint unsigned beat_addr;
    int unsigned     beats;
    longint unsigned due;
  } write_done_t;

  write_burst_t writes[$];
  write_done_t dones[$];
  int writes_q = 0;  // bursts waiting for data, as the DUT sees them
  int outstanding_writes = 0;
  int done_total = 0;
  int handshake_pops = 0;  // first beat taken in the request cycle
  longint unsigned last_due = 0;
  logic pop_enable;
  int plane_done[longint unsigned];
  int row_done[longint unsigned];

  assign wr_data_pop = pop_enable && ((writes_q != 0) || (wr_req_valid && wr_req_ready));

  always @(posedge clk) begin
    if (rst_n) begin
      wr_done <= 1'b0;
      wr_err  <= 1'b0;

      if (wr_req_valid && wr_req_ready) begin
        write_burst_t burst;
        burst.beat_addr = wr_req.addr / BEAT_BYTES;
        burst.beats = wr_req.len + 1;
        burst.popped = 0;
        writes.push_back(burst);
        outstanding_writes++;
        if (wr_req.addr % BEAT_BYTES != 0) fail($sformatf("write addr %h", wr_req.addr));
      end

      if (wr_data_pop) begin
        longint unsigned addr;
        if (writes_q == 0) handshake_pops++;
        if (writes.size() == 0) begin
          fail("write data without a request");
        end else begin
          addr = writes[0].beat_addr + writes[0].popped;
          if (!expect_mem.exists(addr))
            fail($sformatf("write outside the results at %h", addr * BEAT_BYTES));
          if (wr_strb != '1) fail("write strobes not all set");
          mem[addr] = wr_data;
          if (write_count.exists(addr)) fail($sformatf("beat %h written twice", addr * BEAT_BYTES));
          write_count[addr] = 1;
          writes[0].popped++;
          if (writes[0].popped == writes[0].beats) begin
            write_done_t done;
            done.beat_addr = writes[0].beat_addr;
            done.beats = writes[0].beats;
            done.due = cycle + urand(wr_lat_min, wr_lat_max);
            if (done.due <= last_due) done.due = last_due + 1;
            last_due = done.due;
            dones.push_back(done);
            writes.pop_front();
          end
        end
      end
      writes_q <= writes.size();

      if (dones.size() != 0 && dones[0].due <= cycle) begin
        int kind, f;
        longint unsigned index;
        // A compressed DDM burst can cover two planes, so beats are counted one by one
        for (int b = 0; b < dones[0].beats; b++) begin
          f = region(dones[0].beat_addr + b, kind, index);
          if (f >= 0) begin
            if (kind == 0) plane_done[f*4096+index] += 1;
            else row_done[f*4096+index] += 1;
          end
        end
        f = region(dones[0].beat_addr, kind, index);
        wr_done <= 1'b1;
        if (inject_err && done_total == 5) begin
          wr_err <= 1'b1;
          if (f >= 0) f_axi[f] = 1'b1;
        end
        done_total++;
        outstanding_writes--;
        dones.pop_front();
      end

      wr_req_ready <= (outstanding_writes < MAX_WRITES) && chance(100 - stall_pct);
      pop_enable   <= chance(100 - stall_pct);
    end else begin
      wr_done <= 1'b0;
      wr_err <= 1'b0;
      wr_req_ready <= 1'b0;
      pop_enable <= 1'b0;
      writes_q <= 0;
    end
  end

  // CFAR SINK
  int cell_frame = 0;
  int cell_range = 0;
  int cell_bin = 0;
  longint unsigned first_cell_cycle = 0;
  longint unsigned cells_total = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (pow_valid && pow_ready) begin
        int f;
        longint unsigned byte_addr;
        beat_t beat;
        logic [POWER_W-1:0] want;
        f = cell_frame;
        if (cells_total == 0) first_cell_cycle = cycle;
        cells_total++;
        if (f >= num_frames) begin
          fail("power cell after the last frame");
        end else begin
          byte_addr = f_power[f] + (longint'(cell_range) * row_cells(f) + cell_bin) * 4;
          beat = expect_mem[byte_addr/BEAT_BYTES];
          want = beat[(byte_addr%BEAT_BYTES)*8+:POWER_W];
          if (pow.frame != FRAME_W'(f + 16'h100) || pow.slot != f_slot[f][0] ||
              pow.range != RANGE_W'(cell_range) || pow.doppler != LOOP_W'(cell_bin) ||
              pow.last_bin != (cell_bin == row_cells(f) - 1) || pow.last_row != (cell_range == frame_planes(
                  f
              ) - 1) || pow.power != want) begin
            fail($sformatf(
                 "cell frame %0d (%0d,%0d): got frame %h slot %0d r %0d d %0d last %0d%0d power %h, want power %h",
                 f,
                 cell_range,
                 cell_bin,
                 pow.frame,
                 pow.slot,
                 pow.range,
                 pow.doppler,
                 pow.last_row,
                 pow.last_bin,
                 pow.power,
                 want
                 ));
          end
          cell_bin++;
          if (cell_bin == row_cells(f)) begin
            cell_bin = 0;
            cell_range++;
            if (cell_range == frame_planes(f)) begin
              cell_range = 0;
              cells_complete[f] = 1'b1;
              cell_frame++;
            end
          end
        end
      end
      if (cfar_hold_blocks && cells_total != 0 && cycle == first_cell_cycle + cfar_hold &&
          frame_complete[0]) begin
        fail("frame 0 is Doppler-complete at the end of the CFAR hold");
      end
      if (cells_total != 0 && cycle < first_cell_cycle + cfar_hold) pow_ready <= 1'b0;
      else pow_ready <= chance(100 - cfar_stall_pct);
    end else begin
      pow_ready <= 1'b0;
    end
  end

  // OUTPUTS IN RESET
  always @(posedge clk) begin
    if (!rst_n && cycle > 2) begin
      if (frame_ready || rd_req_valid || wr_req_valid || pow_valid || wm_valid || err_valid) begin
        fail("a valid or ready output is high in reset");
      end
    end
  end

  // WATERMARK AND ERRORS
  int unsigned     wm_last            [MAX_FRAMES];
  longint unsigned wm_first_cycle     [MAX_FRAMES];
  int unsigned     wm_first_count     [MAX_FRAMES];
  bit              err_seen           [MAX_FRAMES];
  err_flags_t      err_got            [MAX_FRAMES];
  int unsigned     wm_during_hold = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (err_valid) begin
        int f;
        f = slot_frame[err_slot];
        if (f < 0) fail("error report for an empty slot");
        else begin
          if (err_seen[f]) fail($sformatf("second error report for frame %0d", f));
          err_seen[f] = 1'b1;
          err_got[f]  = err_flags;
        end
      end

      if (wm_valid) begin
        int f;
        f = slot_frame[wm_slot];
        if (f < 0 || frame_complete[f]) begin
          fail("watermark for a slot without a frame in flight");
        end else begin
          if (wm_count <= wm_last[f] || wm_count > frame_planes(f) ||
              (f_ddm[f] && wm_count % DDM_RUN_PLANES != 0)) begin
            fail($sformatf("frame %0d watermark %0d after %0d", f, wm_count, wm_last[f]));
          end
          for (int r = wm_last[f]; r < wm_count; r++) begin
            if (plane_done[f*4096+r] != plane_bytes(
                    f
                ) / BEAT_BYTES || row_done[f*4096+r] != row_cells(f) * 4 / BEAT_BYTES) begin
              fail($sformatf(
                   "frame %0d watermark %0d before plane %0d is written (%0d, %0d beats)",
                   f,
                   wm_count,
                   r,
                   plane_done[f*4096+r],
                   row_done[f*4096+r]
                   ));
            end
          end
          if (wm_last[f] == 0) begin
            wm_first_cycle[f] = cycle;
            wm_first_count[f] = wm_count;
          end
          if (cells_total != 0 && cycle < first_cell_cycle + cfar_hold) wm_during_hold++;
          wm_last[f] = wm_count;
          if (wm_count == frame_planes(f)) begin
            err_flags_t want;
            want = '0;
            want.doppler_overflow = f_ovf[f];
            want.axi_error = f_axi[f];
            want.ecc_double = (ecc_double_first || ecc_shots != 0) && (f == 0);
            want.cube_format = f_format[f];
            frame_complete[f] = 1'b1;
            frame_end_cycle[f] = cycle;
            if (want != '0 && (!(err_seen[f] || err_valid) || (err_valid ? err_flags : err_got[f]) != want)) begin
              fail($sformatf(
                   "frame %0d errors %b, want %b", f, err_valid ? err_flags : err_got[f], want));
            end
            if (want == '0 && (err_seen[f] || err_valid)) begin
              fail($sformatf("frame %0d reported errors %b", f, err_valid ? err_flags : err_got[f]
                   ));
            end
          end
        end
      end
    end
  end

  // PLANE BUFFER ECC
  // Single errors are corrected on every read, and the double error sits in
  // two check bits, so the data stay exact and only the flag of the first
  // frame is raised.
  longint unsigned ecc_corrected = 0;
  longint unsigned ecc_uncorrectable = 0;
  longint unsigned ecc_injected = 0;
  longint unsigned first_read_cycle = 0;
  longint unsigned first_write_cycle = 0;

  // Expected uncorrectable address of the double error. The first beat
  // returned is the first fill write, so its low word carries the injection
  // into buffer 0.
  bit first_beat_seen = 1'b0;
  logic [ECC_ADDR_W-1:0] double_addr;

  always @(posedge clk) begin
    if (rst_n && rd_resp_valid && !first_beat_seen) begin
      int kind, f;
      longint unsigned index;
      longint unsigned beat;
      int unsigned loop_index, group;
      f = region(rd_resp_addr_q, kind, index);
      beat = rd_resp_addr_q - f_cube[f] / BEAT_BYTES - index * plane_bytes(f) / BEAT_BYTES;
      if (f_compress[f]) begin
        loop_index = beat / (NUM_VCH / 16);
        group = 4 * (beat % (NUM_VCH / 16));
      end else begin
        loop_index = beat / (NUM_VCH / 8);
        group = 2 * (beat % (NUM_VCH / 8));
      end
      double_addr = {2'd0, 3'(group % 6), 15'(loop_index * NUM_RX / 2 + group / 6)};
      first_beat_seen = 1'b1;
    end
  end

  // SINGLE SHOTS
  // Each shot is armed at a random gap after the last one was taken, into a
  // random data or check bit, and every one must be corrected exactly once.
  int unsigned shots_armed = 0;
  longint unsigned next_shot = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      ecc_corrected += ecc_event.corrected;
      ecc_uncorrectable += ecc_event.uncorrectable;
      ecc_injected += ecc_event.injected;
      if (ecc_event.uncorrectable != 0 && ecc_shots != 0 && ecc_event.addr != double_addr) begin
        fail($sformatf("uncorrectable address %h, want %h", ecc_event.addr, double_addr));
      end
      if ((ecc_double_first || ecc_shots != 0) && ecc_event.injected) begin
        ecc_inject.armed <= 1'b0;
        next_shot = cycle + urand(100, 2000);
      end else if (ecc_shots != 0 && !ecc_inject.armed && next_shot != 0 && cycle >= next_shot &&
                   shots_armed < ecc_shots) begin
        ecc_inject.armed <= 1'b1;
        ecc_inject.two_bits <= 1'b0;
        ecc_inject.bit_a <= ECC_BIT_W'(urand(0, AXI_DATA_W / 2 + 8));
        shots_armed++;
      end
      if (u_dut.cmp_rd_en && first_read_cycle == 0) first_read_cycle = cycle;
      if (u_dut.cmp_wr_en && first_write_cycle == 0) first_write_cycle = cycle;
    end
  end

  task automatic check_ecc();
    $display("plane buffer ECC: %0d injections, %0d corrected reads, %0d uncorrectable reads",
             ecc_injected, ecc_corrected, ecc_uncorrectable);
    $display("first compute write %0d cycles after the first compute read",
             first_write_cycle - first_read_cycle);
    if (ecc_shots != 0) $display("double error expected at address %h", double_addr);
    if (ecc_single_all && (ecc_corrected == 0 || ecc_uncorrectable != 0)) begin
      fail("single errors were not all corrected");
    end
    if (ecc_double_first && (ecc_injected != 1 || ecc_uncorrectable == 0)) begin
      fail("the double error was not injected once and detected");
    end
    if (ecc_shots != 0 && (ecc_injected != ecc_shots + 1 || ecc_uncorrectable != 1 ||
                           ecc_corrected != ecc_shots)) begin
      fail($sformatf("%0d single shots and one double error, want as many corrected reads and one uncorrectable read",
                     ecc_shots));
    end
    if (!ecc_single_all && !ecc_double_first && ecc_shots == 0 &&
        (ecc_corrected != 0 || ecc_uncorrectable != 0)) begin
      fail("ECC events without an injection");
    end
  endtask

  // WRITE-BACK RATE
  // From the first to the last buffer read of a DDM write-back, a cycle
  // without a read is allowed only for a power-row beat taken from the data
  // queue, which the writer sends first.
  bit wb_open = 1'b0;
  bit wb_open_ddm = 1'b0;
  longint unsigned wb_reads = 0;
  longint unsigned wb_idle = 0;
  longint unsigned wb_power_beats = 0;
  longint unsigned wb_runs = 0;
  longint unsigned wb_worst_idle = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.wb_fire) begin
        wb_open = 1'b1;
        wb_open_ddm = u_dut.desc_q[u_dut.wb_ptr_q].ddm;
        wb_reads = 0;
        wb_idle = 0;
        wb_power_beats = 0;
      end
      if (wb_open) begin
        if (u_dut.wb_rd_en) wb_reads++;
        else if (wb_reads != 0) wb_idle++;
        if (wr_data_pop && u_dut.u_writer.data_pow) wb_power_beats++;
        if (u_dut.wb_released) begin
          wb_open = 1'b0;
          if (wb_open_ddm) begin
            wb_runs++;
            if (wb_idle > wb_worst_idle) wb_worst_idle = wb_idle;
            if (wb_full_rate && wb_idle > wb_power_beats) begin
              fail($sformatf("DDM write-back of %0d beats has %0d idle cycles, %0d power beats",
                             wb_reads, wb_idle, wb_power_beats));
            end
          end
        end
      end
    end else begin
      wb_open = 1'b0;
    end
  end

  // COMPUTE READS
  longint unsigned reads_given_way = 0;  // reads held by a nearly full result queue
  longint unsigned second_writes = 0;
  longint unsigned compute_reads = 0;
  longint unsigned compute_waits = 0;  // plane jobs offered and not taken

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_compute.in_active_q && u_dut.u_compute.queue_full) reads_given_way++;
      if (u_dut.cmp_wr2_en) second_writes++;
      if (u_dut.cmp_rd_en) compute_reads++;
      if (u_dut.cmp_job_valid && !u_dut.cmp_job_ready) compute_waits++;
    end
  end

  // RESULTS
  task automatic check_memory();
    int mismatches = 0;
    foreach (expect_mem[addr]) begin
      if (!mem.exists(addr) || mem[addr] !== expect_mem[addr]) begin
        int kind, f;
        longint unsigned index;
        f = region(addr, kind, index);
        mismatches++;
        if (mismatches <= 10) begin
          fail($sformatf(
               "frame %0d %s %0d beat %h: got %h want %h",
               f,
               kind == 0 ? "plane" : "power row",
               index,
               addr * BEAT_BYTES,
               mem.exists(
                   addr
               ) ? mem[addr] : 'x,
               expect_mem[addr]
               ));
        end
      end
    end
    if (mismatches != 0) fail($sformatf("%0d result beats differ", mismatches));
  endtask

  task automatic dump_results();
    int fd;
    fd = $fopen({vectors, "/mem_out.txt"}, "w");
    foreach (expect_mem[addr]) begin
      if (mem.exists(addr)) $fwrite(fd, "%h %h\n", addr, mem[addr]);
    end
    $fclose(fd);
  endtask

  task automatic report_timing();
    for (int f = 0; f < num_frames; f++) begin
      longint unsigned ideal;
      real per_plane;
      ideal = frame_loops(f) * (f_ddm[f] ? NUM_RX : NUM_VCH) / 4;
      if (wm_last[f] > wm_first_count[f]) begin
        per_plane = real'(frame_end_cycle[f] - wm_first_cycle[f]) /
            real'(wm_last[f] - wm_first_count[f]);
      end else begin
        per_plane = 0.0;
      end
      $display(
          "frame %0d: N %0d L %0d, %0d cycles from hand-over to Doppler-complete, %0.1f cycles per plane (compute %0d)",
          f, frame_planes(f), frame_loops(f), frame_end_cycle[f] - frame_start_cycle[f], per_plane,
          ideal);
      if (perf_pct != 0 && frame_planes(
              f
          ) > 2 && per_plane > real'(ideal) * (1.0 + real'(perf_pct) / 100.0)) begin
        fail($sformatf(
             "frame %0d takes %0.1f cycles per plane, limit %0d%% over %0d",
             f,
             per_plane,
             perf_pct,
             ideal
             ));
      end
    end
  endtask

  // RESTART AFTER A RESET
  // The memory goes back to the input cube, because the engine works in
  // place, and every frame runs again from the first.
  task automatic restart();
    int fd;
    longint unsigned addr;
    beat_t data;
    reads.delete();
    writes.delete();
    dones.delete();
    plane_done.delete();
    read_count.delete();
    write_count.delete();
    row_done.delete();
    outstanding_writes = 0;
    last_due = 0;
    read_beats_total = 0;
    done_total = 0;
    next_frame = 0;
    slot_frame = '{-1, -1};
    cell_frame = 0;
    cell_range = 0;
    cell_bin = 0;
    cells_total = 0;
    for (int f = 0; f < MAX_FRAMES; f++) begin
      frame_complete[f] = 1'b0;
      cells_complete[f] = 1'b0;
      frame_start_cycle[f] = 0;
      wm_last[f] = 0;
      err_seen[f] = 1'b0;
      f_axi[f] = 1'b0;
    end
    mem.delete();
    fd = $fopen({vectors, "/mem_in.txt"}, "r");
    while ($fscanf(fd, "%h %h\n", addr, data) == 2) mem[addr] = data;
    $fclose(fd);
    offer(0);
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "+vectors=<dir> is required");
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("rd_lat_min=%d", rd_lat_min));
    void'($value$plusargs("rd_lat_max=%d", rd_lat_max));
    void'($value$plusargs("wr_lat_min=%d", wr_lat_min));
    void'($value$plusargs("wr_lat_max=%d", wr_lat_max));
    void'($value$plusargs("stall_pct=%d", stall_pct));
    void'($value$plusargs("cfar_stall_pct=%d", cfar_stall_pct));
    void'($value$plusargs("cfar_hold=%d", cfar_hold));
    void'($value$plusargs("perf_pct=%d", perf_pct));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("reset_at=%d", reset_at));
    inject_err = $test$plusargs("inject_err");
    ecc_single_all = $test$plusargs("ecc_single_all");
    ecc_double_first = $test$plusargs("ecc_double_first");
    void'($value$plusargs("ecc_shots=%d", ecc_shots));
    void'($value$plusargs("min_read_run=%d", min_read_run));
    wb_full_rate = $test$plusargs("wb_full_rate");
    cfar_hold_blocks = $test$plusargs("cfar_hold_blocks");
    void'($urandom(seed));

    // Reset falls before the first clock edge, so every flop starts from its
    // reset value and not from the random initial state.
    #1 rst_n = 1'b0;
    load_vectors();
    input_beats = mem.num();
    ctx = '0;
    frame_valid = 1'b0;
    frame_slot = 1'b0;
    rd_req_ready = 1'b0;
    rd_resp_valid = 1'b0;
    rd_resp = '0;
    wr_req_ready = 1'b0;
    pop_enable = 1'b0;
    wr_done = 1'b0;
    wr_err = 1'b0;
    pow_ready = 1'b0;
    dwin_data = '0;
    ecc_inject = '0;
    if (ecc_single_all) begin
      ecc_inject.armed = 1'b1;
      ecc_inject.continuous = 1'b1;
      ecc_inject.bit_a = 8'd77;
    end
    if (ecc_double_first || ecc_shots != 0) begin
      ecc_inject.armed = 1'b1;
      ecc_inject.two_bits = 1'b1;
      ecc_inject.bit_a = 8'd128;
      ecc_inject.bit_b = 8'd133;
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    if (reset_at != 0) begin
      while (cycle < reset_at) @(posedge clk);
      $display("reset at cycle %0d with frame %0d handed over", cycle, next_frame);
      rst_n <= 1'b0;
      @(posedge clk);
      restart();
      repeat (10) @(posedge clk);
      rst_n <= 1'b1;
    end

    while (!(frame_complete[num_frames-1] && cells_complete[num_frames-1]) && cycle < max_cycles) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);

    if (cycle >= max_cycles) begin
      $display(
          "TEST FAILED: watchdog at cycle %0d, frame %0d of %0d handed over, cells of frame %0d",
          cycle, next_frame, num_frames, cell_frame);
      $finish;
    end

    if (reads.size() != 0 || writes.size() != 0 || dones.size() != 0) begin
      fail("memory traffic left after the last frame");
    end
    if (pow_valid) fail("power cell left after the last frame");
    if (read_count.num() != input_beats) begin
      fail($sformatf("%0d of %0d input beats read", read_count.num(), input_beats));
    end
    $display("longest run of back-to-back read beats: %0d", longest_read_run);
    if (longest_read_run < min_read_run) begin
      fail($sformatf("no run of %0d back-to-back read beats", min_read_run));
    end
    if (cfar_hold != 0) begin
      $display("watermark updates while CFAR was held: %0d", wm_during_hold);
      if (wm_during_hold == 0) fail("no plane completed while CFAR was held");
    end

    $display("compute: %0d word reads, %0d cycles with reads held for result writes, %0d second writes",
             compute_reads, reads_given_way, second_writes);
    if (wb_runs != 0) begin
      $display("DDM write-back: %0d runs, at most %0d cycles without a buffer read", wb_runs,
               wb_worst_idle);
    end
    check_memory();
    check_ecc();
    dump_results();
    report_timing();
    $display(
        "%0d read beats, %0d write bursts (%0d with data in the request cycle), %0d power cells",
        read_beats_total, done_total, handshake_pops, cells_total);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
