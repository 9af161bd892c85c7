`timescale 1ns / 1ps

module tb_angle;
  import sgr_pkg::*;

  localparam int unsigned SNAP_BYTES = NUM_VCH * 4;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;

  // OPTIONS
  int unsigned seed = 1;
  int unsigned max_cycles = 400000;
  int unsigned req_stall_pct = 30;
  int unsigned resp_idle_pct = 10;
  int unsigned lat_min = 30;
  int unsigned lat_max = 90;
  int unsigned rec_stall_pct = 20;
  int unsigned det_gap_pct = 20;
  int unsigned rate_limit = 0;  // cycles per detection, 0 for no check
  int unsigned rec_block_period = 0;  // record sink stops for rec_block_len cycles in every period
  int unsigned rec_block_len = 0;
  bit pair_events = 1'b0;  // time held error beats against overflows of the other slot
  int unsigned min_paired = 0;
  int unsigned min_back_to_back = 0;  // compressed beats that follow a beat in the cycle before
  string vectors = ".";

  // CLOCK AND RESET
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  longint unsigned cycle = 0;

  always #1.389 clk_i = !clk_i;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
  end

  // DUT
  frame_ctx_t [1:0] ctx_i;
  logic [1:0][RANGE_W:0] wm_i;
  logic det_valid_i;
  logic det_ready_o;
  det_beat_t det_i;
  logic rd_req_valid_o;
  logic rd_req_ready_i;
  rd_req_t rd_req_o;
  logic rd_resp_valid_i;
  rd_resp_t rd_resp_i;
  logic cal_rd_en_o;
  logic cal_bank_o;
  logic [VCH_W-1:0] cal_addr_o;
  cplx_t cal_data_i;
  logic map_rd_en_o;
  logic map_bank_o;
  logic [VCH_W-1:0] map_addr_o;
  logic [15:0] map_data_i;
  logic rec_valid_o;
  logic rec_ready_i;
  rec_beat_t rec_o;
  logic snap_done_o;
  logic snap_done_slot_o;
  logic err_valid_o;
  logic err_slot_o;
  err_flags_t err_flags_o;

  sgr_angle u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ctx_i           (ctx_i),
    .wm_i            (wm_i),
    .det_valid_i     (det_valid_i),
    .det_ready_o     (det_ready_o),
    .det_i           (det_i),
    .rd_req_valid_o  (rd_req_valid_o),
    .rd_req_ready_i  (rd_req_ready_i),
    .rd_req_o        (rd_req_o),
    .rd_resp_valid_i (rd_resp_valid_i),
    .rd_resp_i       (rd_resp_i),
    .cal_rd_en_o     (cal_rd_en_o),
    .cal_bank_o      (cal_bank_o),
    .cal_addr_o      (cal_addr_o),
    .cal_data_i      (cal_data_i),
    .map_rd_en_o     (map_rd_en_o),
    .map_bank_o      (map_bank_o),
    .map_addr_o      (map_addr_o),
    .map_data_i      (map_data_i),
    .rec_valid_o     (rec_valid_o),
    .rec_ready_i     (rec_ready_i),
    .rec_o           (rec_o),
    .snap_done_o     (snap_done_o),
    .snap_done_slot_o(snap_done_slot_o),
    .err_valid_o     (err_valid_o),
    .err_slot_o      (err_slot_o),
    .err_flags_o     (err_flags_o)
  );

  // STIMULUS
  typedef struct {
    token_e kind;
    int frame;
    int slot;
    int wm_start;
    int wm_step;
    detection_t det;
  } token_t;

  typedef struct {
    string kind;
    int frame;
    int slot;
    int detections;
    int dropped;
    logic [11:0] flags;
    logic [127:0] rec;
  } expect_t;

  int n_log2[2];
  int l_log2[2];
  bit compress[2];
  bit ddm[2];
  logic [31:0] cal_mem[2][NUM_VCH];
  logic [15:0] map_mem[2][NUM_VCH];
  beat_t memory[longint unsigned];
  bit error_beat[longint unsigned];
  token_t tokens[$];
  expect_t expected[$];
  int failures = 0;

  task automatic fail(string text);
    failures++;
    $display("TEST FAILED at cycle %0d: %s", cycle, text);
    if (failures > 10) $fatal(1, "too many failures");
  endtask

  task automatic load_vectors();
    int fd;
    string line;
    string kind;
    int a, b, c, d, e, f, g, h, k;
    longint unsigned address;
    beat_t beat;
    logic [31:0] w0, w1, w2, w3;
    logic [4*NUM_TX-1:0] band_word;

    fd = $fopen({vectors, "/angle_stim.txt"}, "r");
    if (fd == 0) $fatal(1, "no stimulus file in %s", vectors);
    while ($fgets(
        line, fd
    )) begin
      void'($sscanf(line, "%s", kind));
      case (kind)
        "ctx": begin
          void'($sscanf(
              line, "ctx %d %h %d %d %d %d %d %d %d %d", a, address, b, c, d, e, f, g, h, k
          ));
          ctx_i[a] = '0;
          ctx_i[a].cube_base = addr_t'(address);
          ctx_i[a].prof.n_log2 = NLOG2_W'(b);
          ctx_i[a].prof.l_log2 = NLOG2_W'(c);
          ctx_i[a].prof.az_scale = 6'(d);
          ctx_i[a].prof.el_scale = 4'(e);
          ctx_i[a].prof.peak_ratio_shift = 5'(f);
          ctx_i[a].prof.cal_bank = 1'(g);
          ctx_i[a].prof.map_bank = 1'(h);
          ctx_i[a].prof.compress = 1'(k);
          compress[a] = 1'(k);
          n_log2[a] = b;
          l_log2[a] = c;
        end
        "ddm": begin
          void'($sscanf(line, "ddm %d %d %d %h %h", a, b, c, w0, band_word));
          ctx_i[a].prof.mimo = MIMO_DDM;
          ctx_i[a].prof.ddm_bands = 3'(b);
          ctx_i[a].prof.ddm_ambig_shift = 5'(c);
          ctx_i[a].prof.tx_enable = NUM_TX'(w0);
          ctx_i[a].prof.tx_band = band_word;
          ddm[a] = 1'b1;
        end
        "cal": begin
          void'($sscanf(line, "cal %d %d %h", a, b, w0));
          cal_mem[a][b] = w0;
        end
        "map": begin
          void'($sscanf(line, "map %d %d %h", a, b, w0));
          map_mem[a][b] = w0[15:0];
        end
        "mem": begin
          void'($sscanf(line, "mem %h %h", address, beat));
          memory[address] = beat;
        end
        "errbeat": begin
          void'($sscanf(line, "errbeat %h", address));
          error_beat[address] = 1'b1;
        end
        "start": begin
          token_t t;
          void'($sscanf(line, "start %d %d %d %d", a, b, c, d));
          t = '{kind: TOKEN_START, frame: a, slot: b, wm_start: c, wm_step: d, det: '0};
          tokens.push_back(t);
        end
        "entry": begin
          token_t t;
          void'($sscanf(line, "entry %d %d %h %h", a, b, w0, w1));
          t = tokens[$];
          t.kind = TOKEN_ENTRY;
          t.det = '{range: RANGE_W'(a), doppler: LOOP_W'(b), power: w0, noise: w1};
          tokens.push_back(t);
        end
        "end": begin
          token_t t;
          t = tokens[$];
          t.kind = TOKEN_END;
          tokens.push_back(t);
        end
        default: ;
      endcase
    end
    $fclose(fd);

    fd = $fopen({vectors, "/angle_expect.txt"}, "r");
    if (fd == 0) $fatal(1, "no expected file in %s", vectors);
    while ($fgets(
        line, fd
    )) begin
      expect_t x;
      x = '{kind: "", frame: 0, slot: 0, detections: 0, dropped: 0, flags: '0, rec: '0};
      void'($sscanf(line, "%s", kind));
      x.kind = kind;
      case (kind)
        "start": void'($sscanf(line, "start %d %d", x.frame, x.slot));
        "rec": begin
          void'($sscanf(line, "rec %h %h %h %h", w0, w1, w2, w3));
          x.rec = {w3, w2, w1, w0};
        end
        "end":
        void'($sscanf(
            line, "end %d %d %d %d %h", x.frame, x.slot, x.detections, x.dropped, x.flags
        ));
        default: continue;
      endcase
      expected.push_back(x);
    end
    $fclose(fd);
  endtask

  // TABLES
  always @(posedge clk_i) begin
    if (cal_rd_en_o) cal_data_i <= cal_mem[cal_bank_o][cal_addr_o];
    if (map_rd_en_o) map_data_i <= map_mem[map_bank_o][map_addr_o];
  end

  // WATERMARKS
  // A slot takes a new frame only after the END of its last one, as the
  // frame sequencer does.
  int wm_step[2];
  int wm_count[2];
  logic [1:0] slot_busy = '0;
  logic [1:0][RANGE_W:0] wm_prev;

  always @(posedge clk_i) begin
    wm_prev <= wm_i;
    for (int s = 0; s < 2; s++) begin
      if (wm_step[s] != 0 && 32'(wm_i[s]) < (1 << n_log2[s])) begin
        wm_count[s] <= wm_count[s] + 1;
        if (wm_count[s] + 1 >= wm_step[s]) begin
          wm_count[s] <= 0;
          wm_i[s] <= wm_i[s] + 1'b1;
        end
      end
    end
  end

  // DETECTION TOKENS
  // An entry sent before its plane is complete must wait for the watermark.
  // Such entries are counted, so a test can require some.
  int held_entries = 0;
  int min_held = 0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (det_valid_i && det_ready_o) begin
        det_valid_i <= 1'b0;
      end
      if ((!det_valid_i || det_ready_o) && tokens.size() != 0 && $urandom_range(
              99
          ) >= det_gap_pct) begin
        token_t t;
        t = tokens[0];
        if (t.kind != TOKEN_START || !slot_busy[t.slot]) begin
          void'(tokens.pop_front());
          det_valid_i <= 1'b1;
          det_i <= '0;
          det_i.kind <= t.kind;
          det_i.frame <= FRAME_W'(t.frame);
          det_i.slot <= 1'(t.slot);
          det_i.det <= t.det;
          if (t.kind == TOKEN_ENTRY && 32'(wm_i[t.slot]) <= 32'(t.det.range) && wm_step[t.slot] != 0) begin
            held_entries++;
          end
          if (t.kind == TOKEN_START) begin
            slot_busy[t.slot] <= 1'b1;
            wm_i[t.slot] <= (RANGE_W + 1)'(t.wm_start);
            wm_step[t.slot] <= t.wm_step;
            wm_count[t.slot] <= 0;
          end
        end
      end
      if (rec_valid_o && rec_ready_i && rec_o.kind == TOKEN_END) begin
        slot_busy[rec_o.slot] <= 1'b0;
      end
    end
  end

  // MEMORY RESPONDER
  // Requests wait a random latency, then their beats return in random order,
  // interleaved across requests.
  typedef struct {
    addr_t addr;
    int beats;
    int dest;
    longint unsigned ready_at;
    int order[$];
  } pending_t;

  pending_t pending[$];
  int requests = 0;

  // PAIRED EVENTS
  // With +pair_events every error beat is held back. The record sink stops
  // for PAIR_DRAIN cycles after a beat is held, so the results of the
  // detections already in the engine queue up. When a detection's last record
  // leaves and the next one overflows in the other slot, the held beat is
  // returned two cycles later. Its error then reaches the record stage in the
  // cycle in which that overflow does. A beat not paired within PAIR_GIVE_UP
  // cycles is returned anyway.
  localparam int unsigned PAIR_DRAIN = 3000;
  localparam int unsigned PAIR_GIVE_UP = 20000;

  typedef struct {
    longint unsigned address;
    int dest;
    int slot;
    longint unsigned since;
  } held_t;

  held_t held[$];
  longint unsigned pair_at = 0;  // cycle in which the held beat is returned
  int paired = 0;
  int paired_seen = 0;  // pairings that left both slots pending at once
  bit paired_first = 1'b0;

  function automatic bit sink_held();
    return pair_events && held.size() != 0 && cycle < held[0].since + PAIR_DRAIN;
  endfunction

  // A DDM plane holds L rows of NUM_RX samples, a TDM plane L rows of NUM_VCH.
  function automatic int snapshot_plane(addr_t addr, output int slot);
    for (int s = 0; s < 2; s++) begin
      addr_t row_bytes;
      row_bytes = ddm[s] ? addr_t'(NUM_RX * 4) : addr_t'(SNAP_BYTES);
      if (compress[s]) row_bytes = row_bytes / 2;
      if (addr >= ctx_i[s].cube_base && addr < ctx_i[s].cube_base + (row_bytes << (n_log2[s] + l_log2[s]))) begin
        slot = s;
        return int'(((addr - ctx_i[s].cube_base) / row_bytes) >> l_log2[s]);
      end
    end
    slot = -1;
    return -1;
  endfunction

  // The read client has no ready, so a compressed beat that follows another
  // beat in the next cycle shows that the gather takes one decoded beat a cycle.
  longint unsigned last_resp_cycle = 0;
  int back_to_back = 0;

  task automatic respond(int dest, longint unsigned address);
    int slot;
    void'(snapshot_plane(addr_t'(address * BEAT_BYTES), slot));
    if (slot >= 0 && compress[slot] && cycle == last_resp_cycle + 1) back_to_back++;
    last_resp_cycle = cycle;
    rd_resp_valid_i <= 1'b1;
    rd_resp_i.dest  <= DEST_W'(dest);
    rd_resp_i.err   <= error_beat.exists(address);
    if (memory.exists(address)) begin
      rd_resp_i.data <= memory[address];
    end else begin
      rd_resp_i.data <= {8{32'hDEAD_BEEF}};
      fail($sformatf("read of beat 0x%0h with no snapshot", address));
    end
  endtask

  always @(posedge clk_i) begin
    rd_req_ready_i  <= $urandom_range(99) >= req_stall_pct;
    rd_resp_valid_i <= 1'b0;
    if (rst_ni && rd_req_valid_o && rd_req_ready_i) begin
      pending_t p;
      int slot;
      int plane;
      plane = snapshot_plane(rd_req_o.addr, slot);
      if (slot < 0) begin
        fail($sformatf("read of 0x%0h outside both cubes", rd_req_o.addr));
      end else if (!(32'(wm_i[slot]) > plane && 32'(wm_prev[slot]) > plane)) begin
        fail($sformatf(
             "read of plane %0d of slot %0d at 0x%0h with watermark %0d",
             plane,
             slot,
             rd_req_o.addr,
             wm_i[slot]
             ));
      end
      if (rd_req_o.addr % BEAT_BYTES != 0) fail("unaligned read");
      p.addr = rd_req_o.addr;
      p.beats = int'(rd_req_o.len) + 1;
      p.dest = int'(rd_req_o.dest);
      p.ready_at = cycle + longint'($urandom_range(lat_max, lat_min));
      p.order = {};
      for (int k = 0; k < p.beats; k++) p.order.push_back(k);
      p.order.shuffle();
      pending.push_back(p);
      requests++;
    end
    if (rst_ni && held.size() != 0 && (cycle == pair_at || cycle >= held[0].since + PAIR_GIVE_UP)) begin
      held_t h;
      h = held.pop_front();
      if (cycle == pair_at) paired++;
      respond(h.dest, h.address);
    end else if (rst_ni && pending.size() != 0 && $urandom_range(99) >= resp_idle_pct) begin
      int choice[$];
      choice = {};
      for (int k = 0; k < pending.size(); k++) begin
        if (pending[k].ready_at <= cycle) choice.push_back(k);
      end
      if (choice.size() != 0) begin
        int k;
        int beat;
        longint unsigned address;
        k = choice[$urandom_range(choice.size()-1)];
        beat = pending[k].order.pop_front();
        address = longint'(pending[k].addr / BEAT_BYTES) + beat;
        if (pair_events && error_beat.exists(address)) begin
          int slot;
          void'(snapshot_plane(pending[k].addr, slot));
          held.push_back('{address: address, dest: pending[k].dest + beat, slot: slot, since: cycle});
        end else begin
          respond(pending[k].dest + beat, address);
        end
        if (pending[k].order.size() == 0) pending.delete(k);
      end
    end
  end

  // RECORD CHECK
  int records = 0;
  int detections_done = 0;
  err_flags_t slot_flags[2];
  int snap_done_count[2];
  longint unsigned first_record_cycle[$];
  logic last_peak;
  int record_slot = 0;  // slot of the frame whose records are leaving

  // The next detection's overflow is raised four cycles after the last record
  // of this one leaves, provided its result is already queued.
  function automatic void pair_next(expect_t next);
    record_t r;
    r = next.rec;
    if (pair_events && next.kind == "rec" && r.flags[1] && held.size() != 0 &&
        held[0].slot != record_slot && pair_at <= cycle) begin
      pair_at = cycle + 2;
    end
  endfunction

  always @(posedge clk_i) begin
    rec_ready_i <= $urandom_range(
        99
    ) >= rec_stall_pct && !(rec_block_period != 0 && cycle % rec_block_period < rec_block_len) &&
        !sink_held();
    if (rst_ni && err_valid_o) begin
      slot_flags[err_slot_o] = slot_flags[err_slot_o] | err_flags_o;
    end

    // Both slots pending at once leave as slot 0 and then slot 1 in the fifth
    // and sixth cycles after the held beat. Any other timing of the overflow
    // gives another order or other cycles.
    if (pair_events && cycle == pair_at + 5) paired_first = err_valid_o && !err_slot_o;
    if (pair_events && cycle == pair_at + 6 && paired_first && err_valid_o && err_slot_o) begin
      paired_seen++;
    end
    if (rst_ni && snap_done_o) begin
      snap_done_count[snap_done_slot_o]++;
    end
    if (rst_ni && rec_valid_o && rec_ready_i) begin
      expect_t x;
      if (expected.size() == 0) begin
        fail("record beyond the expected list");
      end else begin
        x = expected.pop_front();
        case (x.kind)
          "start": begin
            record_slot = x.slot;
            if (rec_o.kind != TOKEN_START || int'(rec_o.frame) != x.frame || int'(rec_o.slot) != x.slot)
              fail($sformatf(
                   "expected START of frame %0d, got kind %0d frame %0d",
                   x.frame,
                   rec_o.kind,
                   rec_o.frame
                   ));
          end
          "rec": begin
            if (rec_o.kind != TOKEN_ENTRY || rec_o.rec != x.rec)
              fail($sformatf(
                   "record %0d: expected %h, got kind %0d %h", records, x.rec, rec_o.kind, rec_o.rec
                   ));
            if (!rec_o.rec.peak) first_record_cycle.push_back(cycle);
            records++;
            if (!rec_o.rec.flags[0] && expected.size() != 0) pair_next(expected[0]);
          end
          default: begin
            if (rec_o.kind != TOKEN_END || int'(rec_o.frame) != x.frame || int'(rec_o.slot) != x.slot ||
                int'(rec_o.detections) != x.detections || int'(rec_o.dropped) != x.dropped)
              fail($sformatf(
                   "expected END of frame %0d with %0d detections, got kind %0d frame %0d with %0d",
                   x.frame,
                   x.detections,
                   rec_o.kind,
                   rec_o.frame,
                   rec_o.detections
                   ));
            if (12'(slot_flags[x.slot]) != x.flags)
              fail($sformatf(
                   "frame %0d error flags %03h, expected %03h",
                   x.frame,
                   12'(slot_flags[x.slot]),
                   x.flags
                   ));
            if (snap_done_count[x.slot] != 1)
              fail($sformatf("frame %0d had %0d snap_done pulses", x.frame, snap_done_count[x.slot]
                   ));
            slot_flags[x.slot] = '0;
            snap_done_count[x.slot] = 0;
            detections_done += x.detections;
          end
        endcase
      end
    end
  end

  // TRANSFORM SAMPLES FOR THE ENERGY CHECK
  // The grid enters the azimuth lanes as row pairs and the spectrum leaves
  // the elevation lanes as column pairs, read here by hierarchical name.
  int fft_in_fd = 0;
  int fft_out_fd = 0;

  always @(posedge clk_i) begin
    if (rst_ni && fft_in_fd != 0 && u_dut.u_azimuth.lane_accept) begin
      $fdisplay(fft_in_fd, "%h %h", u_dut.u_azimuth.grid_rd_data_i[0],
                u_dut.u_azimuth.grid_rd_data_i[1]);
    end
    if (rst_ni && fft_out_fd != 0 && u_dut.u_elevation.out_valid[0]) begin
      $fdisplay(fft_out_fd, "%h %h", u_dut.u_elevation.out_data[0],
                u_dut.u_elevation.out_data[1]);
    end
  end

  // RUN
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("req_stall_pct=%d", req_stall_pct));
    void'($value$plusargs("resp_idle_pct=%d", resp_idle_pct));
    void'($value$plusargs("lat_min=%d", lat_min));
    void'($value$plusargs("lat_max=%d", lat_max));
    void'($value$plusargs("rec_stall_pct=%d", rec_stall_pct));
    void'($value$plusargs("det_gap_pct=%d", det_gap_pct));
    void'($value$plusargs("rate_limit=%d", rate_limit));
    void'($value$plusargs("min_held=%d", min_held));
    void'($value$plusargs("rec_block_period=%d", rec_block_period));
    void'($value$plusargs("rec_block_len=%d", rec_block_len));
    void'($value$plusargs("vectors=%s", vectors));
    void'($value$plusargs("min_paired=%d", min_paired));
    void'($value$plusargs("min_back_to_back=%d", min_back_to_back));
    pair_events = $test$plusargs("pair_events");
    void'($urandom(seed));

    ctx_i = '0;
    ddm = '{1'b0, 1'b0};
    wm_i = '0;
    wm_step = '{0, 0};
    slot_flags = '{'0, '0};
    snap_done_count = '{0, 0};
    det_valid_i = 1'b0;
    det_i = '0;
    rd_resp_valid_i = 1'b0;
    rd_resp_i = '0;
    load_vectors();
    fft_in_fd  = $fopen({vectors, "/angle_fft_in.txt"}, "w");
    fft_out_fd = $fopen({vectors, "/angle_fft_out.txt"}, "w");
    $display("%0d tokens, %0d expected beats, %0d snapshot beats", tokens.size(), expected.size(),
             memory.size());

    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;

    while (expected.size() != 0 && cycle < max_cycles) @(posedge clk_i);
    repeat (20) @(posedge clk_i);

    if (expected.size() != 0)
      fail($sformatf("watchdog: %0d expected beats missing", expected.size()));
    if (pending.size() != 0) fail("reads still outstanding");

    // Rate over the middle half, away from pipeline fill and drain.
    if (first_record_cycle.size() >= 8) begin
      int  lo;
      int  hi;
      real rate;
      lo   = first_record_cycle.size() / 4;
      hi   = first_record_cycle.size() - 1 - first_record_cycle.size() / 4;
      rate = real'(first_record_cycle[hi] - first_record_cycle[lo]) / real'(hi - lo);
      $display("cycles per detection: %0.1f over detections %0d to %0d", rate, lo, hi);
      if (rate_limit != 0 && rate > real'(rate_limit))
        fail($sformatf("rate %0.1f cycles per detection above %0d", rate, rate_limit));
    end

    $display(
        "%0d records, %0d detections, %0d read requests, %0d entries sent ahead of the watermark",
        records, detections_done, requests, held_entries);
    if (held_entries < min_held)
      fail($sformatf("only %0d entries waited on the watermark", held_entries));
    if (pair_events) begin
      $display("%0d error beats returned against an overflow, %0d left both slots pending", paired,
               paired_seen);
    end
    if (paired_seen < min_paired) begin
      fail($sformatf("%0d pairings left both slots pending, %0d wanted", paired_seen, min_paired));
    end
    if (compress[0] || compress[1]) begin
      $display("%0d compressed beats followed a beat in the cycle before", back_to_back);
    end
    if (back_to_back < min_back_to_back) begin
      fail($sformatf("%0d compressed beats back to back, %0d wanted", back_to_back, min_back_to_back));
    end
    $fclose(fft_in_fd);
    $fclose(fft_out_fd);
    if (failures == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
