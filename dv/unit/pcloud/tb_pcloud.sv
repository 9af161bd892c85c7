// Point-cloud writer against a software consumer model of the ring.
module tb_pcloud;
  import sgr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned RING_SIZE = 32 + 2 * LIST_DEPTH * 16;
  localparam longint unsigned RING_BASE = 40'h12_3450_0000;
  localparam int unsigned FRAMES = 40;

  logic clk;
  logic rst_n;

  frame_ctx_t [1:0] ctx;
  err_flags_t [1:0] slot_err;
  logic [1:0][31:0] slot_sat;
  logic [1:0][15:0] slot_runs;
  logic [1:0]       dop_done;
  logic [31:0]      rd_ptr;
  logic [31:0]      wr_ptr;
  logic             ring_full;
  logic             rec_valid;
  logic             rec_ready;
  rec_beat_t        rec_beat;
  logic             req_valid;
  logic             req_ready;
  wr_req_t          req;
  beat_t            wr_data;
  strb_t            wr_strb;
  logic             pop;
  logic             done;
  logic             hdr_done;
  logic             hdr_done_slot;

  sgr_pcloud u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .ctx_i          (ctx),
    .slot_err_i     (slot_err),
    .slot_sat_i     (slot_sat),
    .slot_runs_i    (slot_runs),
    .dop_done_i     (dop_done),
    .ring_base_i    (addr_t'(RING_BASE)),
    .ring_size_i    (32'(RING_SIZE)),
    .ring_rd_ptr_i  (rd_ptr),
    .ring_wr_ptr_o  (wr_ptr),
    .ring_full_o    (ring_full),
    .rec_valid_i    (rec_valid),
    .rec_ready_o    (rec_ready),
    .rec_i          (rec_beat),
    .wr_req_valid_o (req_valid),
    .wr_req_ready_i (req_ready),
    .wr_req_o       (req),
    .wr_data_o      (wr_data),
    .wr_strb_o      (wr_strb),
    .wr_data_pop_i  (pop),
    .wr_done_i      (done),
    .wr_err_i       (1'b0),
    .hdr_done_o     (hdr_done),
    .hdr_done_slot_o(hdr_done_slot)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  int unsigned errors = 0;

  task automatic fail(string message);
    errors++;
    if (errors < 10) $display("ERROR: %s", message);
  endtask

  // RING MEMORY AND OWNERSHIP
  byte unsigned ring[RING_SIZE];
  bit           unread[RING_SIZE];  // published to software and not yet consumed

  // WRITE CLIENT RESPONDER
  wr_req_t     accepted[$];
  int unsigned beats_left = 0;
  int unsigned offset;
  int unsigned done_delay[$];
  int unsigned outstanding = 0;
  bit          header_allowed[2];

  always @(posedge clk) begin
    req_ready <= ($urandom % 100) < 60;
  end

  assign pop = (accepted.size() != 0) && pop_enable;
  logic pop_enable;
  always @(posedge clk) pop_enable <= ($urandom % 100) < 80;

  always @(posedge clk) begin
    if (rst_n) begin
      if (req_valid && req_ready) begin
        if ((req.addr - addr_t'(RING_BASE)) >= addr_t'(RING_SIZE) || req.addr[4:0] != '0) begin
          fail($sformatf("request outside the ring or misaligned: %h", req.addr));
        end
        accepted.push_back(req);
        outstanding++;
      end
      if (pop) begin
        offset = int'(accepted[0].addr - addr_t'(RING_BASE)) + 32 * (int'(accepted[0].len) + 1 - beats_remaining());
        for (int b = 0; b < 32; b++) begin
          if (wr_strb[b]) begin
            if (offset + b >= RING_SIZE) begin
              fail("write past the ring end");
            end else begin
              if (unread[offset+b]) fail($sformatf("write to unread byte at offset %0d", offset + b));
              ring[offset+b] = wr_data[8*b+:8];
            end
          end
        end
        beats_done++;
        if (beats_done == int'(accepted[0].len) + 1) begin
          beats_done = 0;
          void'(accepted.pop_front());
          done_delay.push_back(2 + $urandom % 40);
        end
      end
    end
  end

  int unsigned beats_done = 0;
  function automatic int unsigned beats_remaining();
    return int'(accepted[0].len) + 1 - beats_done;
  endfunction

  // Done pulses in request order after a random delay
  int unsigned done_wait = 0;
  always @(posedge clk) begin
    done <= 1'b0;
    if (rst_n && done_delay.size() != 0) begin
      if (done_wait >= done_delay[0]) begin
        done <= 1'b1;
        void'(done_delay.pop_front());
        done_wait = 0;
        outstanding--;
      end else begin
        done_wait++;
      end
    end
  end

  // EXPECTED FRAMES
  typedef struct {
    int unsigned frame;
    int unsigned slot;
    int unsigned records;
    int unsigned detections;
    int unsigned dropped;
    bit          overflow;
    int unsigned errors;
    int unsigned sat;
    int unsigned runs;
    int unsigned n_log2;
    int unsigned l_log2;
    bit          compress;
    bit          mimo;
    int unsigned ddm_bands;
  } frame_t;

  frame_t   sent_frames[$];
  bit       ddm_run;  // +ddm: DDM frames and ambiguity flags
  int unsigned flagged_records = 0;
  record_t  sent_records[$];
  int unsigned published_frames = 0;
  int unsigned consumed_frames = 0;

  // Publication follows the last done of the frame
  always @(posedge clk) begin
    if (rst_n && hdr_done) begin
      if (outstanding != 0 || done_delay.size() != 0) fail("frame published with writes outstanding");
      if (!header_allowed[hdr_done_slot]) fail("header written before Doppler-complete");
      published_frames++;
    end
  end

  function automatic int unsigned ring_word(int unsigned at);
    int unsigned value = 0;
    for (int b = 0; b < 4; b++) value |= int'(ring[(at + b) % RING_SIZE]) << (8 * b);
    return value;
  endfunction

  // Bytes between the old and new write pointer become software's
  logic [31:0] wr_ptr_q;
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (wr_ptr != wr_ptr_q) begin
      for (int unsigned at = wr_ptr_q[30:0], int k = 0; k < RING_SIZE; k++) begin
        if ({wr_ptr_q[31] ^ (at + k >= RING_SIZE), 31'((at + k) % RING_SIZE)} == wr_ptr) break;
        unread[(at + k) % RING_SIZE] = 1'b1;
      end
      wr_ptr_q <= wr_ptr;
    end
  end

  // SOFTWARE CONSUMER
  // Reads whole frames from rd_ptr to wr_ptr, sometimes late, and checks every word. It reads up
  // to wr_ptr_q, because a frame taken in the half cycle before the ownership map has followed
  // wr_ptr would have its bytes marked unread again after they were consumed.
  task automatic consume();
    int unsigned at;
    int unsigned length;
    frame_t f;
    record_t r;
    logic [127:0] words;
    forever begin
      @(negedge clk);
      if (rd_ptr != wr_ptr_q && ($urandom % 100) < 3) begin
        f = sent_frames.pop_front();
        at = rd_ptr[30:0];
        if (ring_word(at + 0) != f.frame) fail($sformatf("frame word %h, expected %h", ring_word(at), f.frame));
        if (ring_word(at + 4) != f.records) fail("record count");
        if (ring_word(at + 8) != f.detections) fail("detection count");
        if (ring_word(at + 12) != f.dropped) fail("dropped count");
        if (ring_word(at + 16) != f.errors) fail($sformatf("errors %h, expected %h", ring_word(at + 16), f.errors));
        if (ring_word(at + 20) != (f.n_log2 | (f.l_log2 << 4) | (f.slot << 8) | (f.compress << 9)
                                   | (f.mimo << 10) | ((f.mimo ? f.ddm_bands : 0) << 11)
                                   | (f.runs << 16))) begin
          fail($sformatf("profile word %h", ring_word(at + 20)));
        end
        if (ring_word(at + 24) != f.sat) fail("saturation word");
        if (ring_word(at + 28) != 32'h4853_5253) fail("magic word");
        for (int i = 0; i < f.records; i++) begin
          r = sent_records.pop_front();
          for (int w = 0; w < 4; w++) words[32*w+:32] = ring_word(at + 32 + 16 * i + 4 * w);
          if (words != r) fail($sformatf("frame %0d record %0d differs", f.frame, i));
        end
        length = 32 + 16 * f.records;
        for (int b = 0; b < length; b++) unread[(at + b) % RING_SIZE] = 1'b0;
        at = rd_ptr[30:0] + length;
        rd_ptr <= (at >= RING_SIZE) ? {!rd_ptr[31], 31'(at - RING_SIZE)} : {rd_ptr[31], 31'(at)};
        consumed_frames++;
      end
    end
  endtask

  // RECORD SOURCE
  logic fired_q;
  always @(posedge clk) fired_q <= rec_valid && rec_ready;

  task automatic send(rec_beat_t beat);
    while (($urandom % 100) < 20) begin
      rec_valid = 1'b0;
      @(negedge clk);
    end
    rec_beat  = beat;
    rec_valid = 1'b1;
    do @(negedge clk); while (!fired_q);
    rec_valid = 1'b0;
  endtask

  task automatic produce();
    rec_beat_t beat;
    frame_t f;
    int unsigned count;
    for (int n = 0; n < FRAMES; n++) begin
      f.frame = 100 + n;
      f.slot  = n % 2;
      // A full-size frame fills the minimum ring exactly
      count = (n % 7 == 3) ? 2 * LIST_DEPTH : $urandom % (2 * LIST_DEPTH + 1);
      f.records    = count;
      f.detections = (count + 1) / 2;
      // A saturated dropped count comes with the overflow flag, as from the list
      f.dropped    = (n % 5 == 0) ? 3 : (n % 5 == 2) ? 65535 : 0;
      f.overflow   = (f.dropped != 0);
      f.n_log2     = 7 + n % 3;
      f.l_log2     = 5 + n % 4;
      f.sat        = (n % 4 == 1) ? 1000 + n : 0;
      f.runs       = (n % 3 == 2) ? 65535 - n : n;
      f.compress   = (n % 4 >= 2);
      // With +ddm most frames are DDM. A TDM frame then carries band fields that the header must not show.
      f.mimo       = ddm_run && (n % 3 != 1);
      f.ddm_bands  = ddm_run ? (f.mimo ? 2 + n % 3 : 7 - n % 4) : 0;
      wait (sent_frames.size() < 8);
      // The slot's context and status belong to this frame until its header is out
      ctx[f.slot].prof.n_log2 = NLOG2_W'(f.n_log2);
      ctx[f.slot].prof.l_log2 = NLOG2_W'(f.l_log2);
      ctx[f.slot].prof.compress = f.compress;
      ctx[f.slot].prof.mimo = mimo_e'(f.mimo);
      ctx[f.slot].prof.ddm_bands = 3'(f.ddm_bands);
      ctx[f.slot].prof.ddm_ambig_shift = ddm_run ? 5'(n) : '0;
      ctx[f.slot].prof.tx_enable = ddm_run ? NUM_TX'(12'hA5F) : '0;
      // cube_format on some frames, and reserved bits that the header must not carry
      slot_err[f.slot]        = err_flags_t'(16'(n % 3 == 0 ? 16'h0004 : 16'h0000)
                                             | 16'(n % 5 == 1 ? 16'h0800 : 16'h0000)
                                             | 16'(n % 7 == 4 ? 16'hF000 : 16'h0000));
      slot_sat[f.slot]        = f.sat;
      slot_runs[f.slot]       = 16'(f.runs);
      dop_done[f.slot]        = 1'b0;
      header_allowed[f.slot]  = 1'b0;
      f.errors = (32'(slot_err[f.slot]) & 32'h0FFF) | (f.overflow ? 32'h0200 : 0)
                 | (f.sat != 0 ? 32'h0400 : 0);
      sent_frames.push_back(f);
      beat = '0;
      beat.kind  = TOKEN_START;
      beat.frame = FRAME_W'(f.frame);
      beat.slot  = f.slot[0];
      send(beat);
      for (int i = 0; i < count; i++) begin
        beat.kind = TOKEN_ENTRY;
        beat.rec  = record_t'({$urandom, $urandom, $urandom, $urandom});
        // ambiguity flag of the angle engine, only in a DDM frame
        if (ddm_run) beat.rec.flags[2] = f.mimo && (i % 2 == 0);
        if (beat.rec.flags[2]) flagged_records++;
        sent_records.push_back(beat.rec);
        send(beat);
      end
      beat.kind       = TOKEN_END;
      beat.rec        = '0;
      beat.detections = 16'(f.detections);
      beat.dropped    = 16'(f.dropped);
      beat.overflow   = f.overflow;
      send(beat);
      // Doppler-complete arrives late on some frames
      repeat ((n % 3) * 200) @(negedge clk);
      header_allowed[f.slot] = 1'b1;
      dop_done[f.slot]       = 1'b1;
      wait (published_frames == n + 1);
      @(negedge clk);
    end
  endtask

  int unsigned cycles = 0;
  int unsigned full_cycles = 0;
  always @(posedge clk) begin
    cycles++;
    if (ring_full) full_cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog, %0d frames published, %0d consumed", published_frames, consumed_frames);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    ddm_run   = $test$plusargs("ddm");
    ctx       = '0;
    slot_err  = '0;
    slot_sat  = '0;
    slot_runs = '0;
    dop_done  = '0;
    rd_ptr    = '0;
    rec_valid = 1'b0;
    rec_beat  = '0;
    rst_n     = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    fork
      consume();
    join_none
    produce();
    wait (consumed_frames == FRAMES);
    if (full_cycles == 0) fail("the ring never filled, so the stall was not exercised");
    if (ddm_run && flagged_records == 0) fail("no record with the ambiguity flag");
    $display("%0d frames, ring full for %0d cycles", FRAMES, full_cycles);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
