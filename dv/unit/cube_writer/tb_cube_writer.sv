module tb_cube_writer;
  import sgr_pkg::*;

  // About twice the longest test (cube_writer_compress, 774,000 cycles), because a mutant that
  // hangs runs to this count at -O0
  localparam int unsigned WATCHDOG_CYCLES = 1_500_000;
  localparam int unsigned N_LOG2 = 7;
  localparam int unsigned L_LOG2 = 2;  // below the legal minimum to keep runs short
  localparam int unsigned N = 1 << N_LOG2;
  localparam int unsigned CHIRPS = NUM_TX << L_LOG2;
  localparam longint unsigned PLANE = (longint'(NUM_VCH) * 4) << L_LOG2;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "TEST FAILED watchdog at cycle %0d", cycle);
  end

  // DUT
  frame_ctx_t [        1:0] ctx;
  logic                     in_valid;
  logic                     in_ready;
  bin_beat_t                in_beat;
  logic                     grant;
  logic                     grant_slot;
  logic                     abort;
  logic                     abort_slot;
  logic       [FRAME_W-1:0] abort_frame;
  logic                     req_valid;
  logic                     req_ready;
  wr_req_t                  req;
  beat_t                    wdata;
  strb_t                    wstrb;
  logic                     pop;
  logic                     done;
  logic                     werr;
  logic                     front_done;
  logic                     front_done_slot;
  logic                     abort_done;
  logic                     abort_done_slot;
  logic                     err_valid;
  logic                     err_slot;
  err_flags_t               err_flags;
  ecc_inject_t              ecc_inject;
  ecc_event_t               ecc_event;

  sgr_cube_writer u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .ctx_i            (ctx),
    .in_valid_i       (in_valid),
    .in_ready_o       (in_ready),
    .in_i             (in_beat),
    .grant_i          (grant),
    .grant_slot_i     (grant_slot),
    .abort_i          (abort),
    .abort_slot_i     (abort_slot),
    .abort_frame_i    (abort_frame),
    .wr_req_valid_o   (req_valid),
    .wr_req_ready_i   (req_ready),
    .wr_req_o         (req),
    .wr_data_o        (wdata),
    .wr_strb_o        (wstrb),
    .wr_data_pop_i    (pop),
    .wr_done_i        (done),
    .wr_err_i         (werr),
    .front_done_o     (front_done),
    .front_done_slot_o(front_done_slot),
    .abort_done_o     (abort_done),
    .abort_done_slot_o(abort_done_slot),
    .err_valid_o      (err_valid),
    .err_slot_o       (err_slot),
    .err_flags_o      (err_flags),
    .ecc_inject_i     (ecc_inject),
    .ecc_event_o      (ecc_event)
  );

  int errors = 0;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "TEST FAILED too many errors");
  endtask

  function automatic int bitrev(int v, int bits);
    int r = 0;
    for (int b = 0; b < bits; b++) r |= ((v >> b) & 1) << (bits - 1 - b);
    return r;
  endfunction

  function automatic logic [31:0] sample_of(int frame, int chirp, int x, int bin);
    int unsigned h;
    h = (frame * 7919 + chirp * 104729 + x * 1299709 + bin * 15485863) ^ 32'h2545f491;
    h = h ^ (h >> 13);
    h = h * 32'h5bd1e995;
    h = h ^ (h >> 15);
    return h;
  endfunction

  // EXPECTED CUBE
  // Sample (chirp c, channel x) of bin r lands at cube_base + r * P + (c * NUM_RX + x) * 4.
  addr_t  cube_base    [2];
  int     frame_slot   [int];
  bit     frame_aborted[int];
  longint abort_cycle  [int];

  function automatic addr_t sample_addr(int slot, int chirp, int x, int bin,
                                       longint plane = PLANE);
    return cube_base[slot] + addr_t'(longint'(bin) * plane) + addr_t'((chirp * NUM_RX + x) * 4);
  endfunction

  // WRITE CLIENT
  // Stands in for the memory port: random request acceptance, beats popped
  // only for accepted bursts, dones in order after a random delay.
  typedef struct {
    addr_t addr;
    int    slot;
    int    beats_left;
  } burst_t;

  typedef struct {
    longint at;
    int     slot;
  } pending_done_t;

  burst_t               bursts                 [$];  // accepted, beats still to pop
  pending_done_t        dones                  [$];  // popped, done still to return
  int                   req_ready_percent = 70;
  int                   pop_percent = 80;
  bit                   inject_error = 1'b0;
  logic          [31:0] mem                    [longint];  // 4-byte words written
  int                   mem_writes             [longint];
  int                   bursts_total = 0;
  int                   outstanding            [2] = '{0, 0};
  logic                 pop_gate;

  function automatic int slot_of_addr(addr_t a);
    return (a >= cube_base[1]) ? 1 : 0;
  endfunction

  always @(posedge clk) begin
    req_ready <= ($urandom_range(99) < req_ready_percent);
    pop_gate  <= ($urandom_range(99) < pop_percent);
  end

  always_comb pop = bursts.size() != 0 && pop_gate;

  always @(posedge clk) begin
    if (rst_n) begin
      // Pop a beat of the oldest accepted burst
      if (pop) begin
        addr_t a;
        a = bursts[0].addr + addr_t'((8 - bursts[0].beats_left) * 32);
        if (wstrb != '0 && frame_aborted.exists(
                slot_frame[bursts[0].slot]
            ) && cycle > abort_cycle[slot_frame[bursts[0].slot]] + 1) begin
          fail($sformatf(
               "sample of aborted frame %0d written after the abort", slot_frame[bursts[0].slot]));
        end
        for (int w = 0; w < 8; w++) begin
          logic [3:0] st;
          st = wstrb[4*w+:4];
          if (st == 4'hf) begin
            longint key;
            key = longint'(a) + 4 * w;
            mem[key] = wdata[32*w+:32];
            mem_writes[key] = mem_writes.exists(key) ? mem_writes[key] + 1 : 1;
          end else if (st != 4'h0) begin
            fail("partial strobe");
          end
        end
        bursts[0].beats_left--;
        if (bursts[0].beats_left == 0) begin
          pending_done_t d;
          d.at   = cycle + $urandom_range(60, 10);
          d.slot = bursts[0].slot;
          dones.push_back(d);
          void'(bursts.pop_front());
        end
      end
      // Accept a request
      if (req_valid && req_ready) begin
        burst_t b;
        if (req.len != 4'd7) fail("burst length");
        if (req.addr[7:0] != 8'h00) fail("burst not 256-byte aligned");
        if ((req.addr & 40'hfff) + 256 > 4096) fail("burst crosses 4 KiB");
        b.addr = req.addr;
        b.slot = slot_of_addr(req.addr);
        b.beats_left = 8;
        bursts.push_back(b);
        bursts_total++;
        outstanding[b.slot]++;
      end
    end
  end

  always @(posedge clk) begin
    done <= 1'b0;
    werr <= 1'b0;
    if (rst_n && dones.size() != 0 && cycle >= dones[0].at && !done) begin
      outstanding[dones[0].slot]--;
      void'(dones.pop_front());
      done <= 1'b1;
      werr <= inject_error && ($urandom_range(99) < 20);
    end
  end

  // COMPLETION EVENTS
  int         front_done_count[int];  // by frame
  int         abort_done_count[int];
  int         slot_frame      [2];  // frame owning each slot
  bit         slot_free       [2] = '{1'b1, 1'b1};
  err_flags_t last_err        [2];
  bit         err_seen        [2];

  always @(posedge clk) begin
    if (rst_n) begin
      if (err_valid) begin
        last_err[err_slot] = err_flags;
        err_seen[err_slot] = 1'b1;
      end
      if (front_done) begin
        int f;
        f = slot_frame[front_done_slot];
        front_done_count[f] = front_done_count.exists(f) ? front_done_count[f] + 1 : 1;
        if (!err_seen[front_done_slot])
          fail($sformatf("frame %0d done without its error flags", f));
        if (outstanding[front_done_slot] != 0) fail("front done with writes outstanding");
        err_seen[front_done_slot]  = 1'b0;
        slot_free[front_done_slot] = 1'b1;
      end
      if (abort_done) begin
        int f;
        f = slot_frame[abort_done_slot];
        abort_done_count[f] = abort_done_count.exists(f) ? abort_done_count[f] + 1 : 1;
        if (outstanding[abort_done_slot] != 0) fail("abort done with writes outstanding");
        slot_free[abort_done_slot] = 1'b1;
      end
    end
  end

  // DRIVER
  // Beats are queued by the scenario and presented by a clocked process,
  // with a random idle cycle now and then.
  int        in_gap_percent = 10;
  bin_beat_t in_queue            [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else if (!in_valid || in_ready) begin
      if (in_queue.size() != 0 && $urandom_range(99) >= in_gap_percent) begin
        in_beat  <= in_queue.pop_front();
        in_valid <= 1'b1;
      end else begin
        in_valid <= 1'b0;
      end
    end
  end

  task automatic send_beat(bin_beat_t b);
    in_queue.push_back(b);
  endtask

  // Waits until every queued beat has been taken
  task automatic flush_input();
    while (in_queue.size() != 0 || (in_valid && !in_ready)) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic send_chirp(int frame, int slot, int chirp, err_flags_t err);
    bin_beat_t b;
    b = '0;
    b.desc.frame = FRAME_W'(frame);
    b.desc.slot = 1'(slot);
    b.desc.chirp = CHIRP_W'(chirp);
    b.desc.loop = LOOP_W'(chirp / NUM_TX);
    b.desc.tx = TX_W'(chirp % NUM_TX);
    b.desc.n_log2 = NLOG2_W'(N_LOG2);
    b.desc.last_chirp = chirp == CHIRPS - 1;
    b.desc.err = err;
    for (int j = 0; j < NUM_PAIRS; j++) begin
      for (int p = 0; p < N; p++) begin
        b.pair = PAIR_W'(j);
        b.bin = RANGE_W'(bitrev(p, N_LOG2));
        b.last = j == NUM_PAIRS - 1 && p == N - 1;
        b.sample[0] = sample_of(frame, chirp, 2 * j, int'(b.bin));
        b.sample[1] = sample_of(frame, chirp, 2 * j + 1, int'(b.bin));
        send_beat(b);
      end
    end
  endtask

  task automatic send_frame(int frame, int slot, int chirps, int short_chirp = -1, int first = 0);
    for (int c = first; c < first + chirps; c++) begin
      err_flags_t err;
      err = '0;
      if (c == short_chirp) err.chirp_short = 1'b1;
      if (frame == 1 && c == 5) err.range_overflow = 1'b1;
      send_chirp(frame, slot, c, err);
    end
  endtask

  // The frame's context follows its grant by one cycle, as in control
  task automatic claim_slot(int slot, int frame);
    while (!slot_free[slot]) @(posedge clk);
    slot_free[slot]   = 1'b0;
    slot_frame[slot]  = frame;
    frame_slot[frame] = slot;
    grant <= 1'b1;
    grant_slot <= 1'(slot);
    @(posedge clk);
    grant <= 1'b0;
    ctx[slot].frame = FRAME_W'(frame);
  endtask

  // The abort comes while beats of the frame are still queued
  task automatic send_abort(int frame, int slot);
    while (in_queue.size() > 3 * N) @(posedge clk);
    abort <= 1'b1;
    abort_slot <= 1'(slot);
    abort_frame <= FRAME_W'(frame);
    @(posedge clk);
    abort <= 1'b0;
    frame_aborted[frame] = 1'b1;
    abort_cycle[frame]   = cycle;
  endtask

  // ECC
  // A double error passes the word on as read, so its samples are expected
  // with the injected data bits flipped.
  localparam int unsigned CODE_W = 72;  // 64 data and 8 check bits
  localparam int unsigned TILE_ADDR_W = RANGE_W + 3;

  logic [31:0] sample_flip[longint];  // by sample address
  int want_corrected = 0;
  int want_uncorrectable = 0;
  int want_double_addr[$];
  int got_corrected = 0;
  int got_uncorrectable = 0;
  int got_injected = 0;
  int got_double_addr[$];
  int shots_armed = 0;

  function automatic logic [31:0] expected_sample(longint key, int frame, int c, int x, int r);
    return sample_of(frame, c, x, r) ^ (sample_flip.exists(key) ? sample_flip[key] : 32'h0);
  endfunction

  // The testbench disarms a single shot on its injected pulse, as control does
  always @(posedge clk) begin
    if (rst_n) begin
      got_corrected += int'(ecc_event.corrected);
      got_uncorrectable += int'(ecc_event.uncorrectable);
      if (ecc_event.uncorrectable > ECC_COUNT_W'(1)) fail("two uncorrectable words in one beat");
      if (ecc_event.uncorrectable != 0) got_double_addr.push_back(int'(ecc_event.addr));
      if (ecc_event.injected && !ecc_inject.continuous) begin
        got_injected++;
        ecc_inject.armed <= 1'b0;
      end
    end
  end

  function automatic ecc_inject_t random_inject(bit continuous);
    ecc_inject_t cfg;
    cfg = '0;
    cfg.armed = 1'b1;
    cfg.continuous = continuous;
    cfg.two_bits = $urandom_range(99) < 40;
    cfg.bit_a = ECC_BIT_W'($urandom_range(CODE_W - 1));
    do cfg.bit_b = ECC_BIT_W'($urandom_range(CODE_W - 1)); while (cfg.bit_b == cfg.bit_a);
    return cfg;
  endfunction

  // Word m of a chirp in input order: pair m / N at bin bitrev(m mod N)
  bit frame_double[int];  // by frame

  task automatic model_flip(int frame, int slot, int tile, int chirp, int m, ecc_inject_t cfg);
    int pair;
    int bin;
    int word;
    int bank;
    int addr;
    logic [63:0] mask;
    pair = m / N;
    bin = bitrev(m % N, N_LOG2);
    word = ((chirp % TILE_CHIRPS) << PAIR_W) | pair;
    bank = (tile % 2) * 4 + word % 4;
    addr = (bin << 3) | (word / 4);
    mask = '0;
    if (int'(cfg.bit_a) < 64) mask[cfg.bit_a] = 1'b1;
    if (cfg.two_bits && int'(cfg.bit_b) < 64) mask[cfg.bit_b] = 1'b1;
    if (cfg.two_bits) begin
      frame_double[frame] = 1'b1;
      want_uncorrectable++;
      want_double_addr.push_back((bank << TILE_ADDR_W) | addr);
      for (int k = 0; k < 2; k++) begin
        longint key;
        key = longint'(sample_addr(slot, chirp, 2 * pair + k, bin));
        sample_flip[key] = mask[32*k+:32];
      end
    end else begin
      want_corrected++;
    end
  endtask

  // Beats are held back while the injection is armed, so the first write
  // after it is the known one
  task automatic arm(ecc_inject_t cfg);
    flush_input();
    repeat (3) @(posedge clk);
    ecc_inject <= cfg;
    if (cfg.armed && !cfg.continuous) shots_armed++;
    @(posedge clk);
  endtask

  task automatic send_ecc_frame(int frame, int slot, int first_tile);
    for (int c = 0; c < CHIRPS; c++) begin
      bin_beat_t beats[$];
      int        kind;
      int        tile;
      bin_beat_t b;
      tile = first_tile + c / TILE_CHIRPS;
      b = '0;
      b.desc.frame = FRAME_W'(frame);
      b.desc.slot = 1'(slot);
      b.desc.chirp = CHIRP_W'(c);
      b.desc.loop = LOOP_W'(c / NUM_TX);
      b.desc.tx = TX_W'(c % NUM_TX);
      b.desc.n_log2 = NLOG2_W'(N_LOG2);
      b.desc.last_chirp = c == CHIRPS - 1;
      for (int j = 0; j < NUM_PAIRS; j++) begin
        for (int p = 0; p < N; p++) begin
          b.pair = PAIR_W'(j);
          b.bin = RANGE_W'(bitrev(p, N_LOG2));
          b.last = j == NUM_PAIRS - 1 && p == N - 1;
          b.sample[0] = sample_of(frame, c, 2 * j, int'(b.bin));
          b.sample[1] = sample_of(frame, c, 2 * j + 1, int'(b.bin));
          beats.push_back(b);
        end
      end
      kind = $urandom_range(99);
      if (kind < 20) begin
        // Single shot
        ecc_inject_t cfg;
        int m;
        m = $urandom_range(beats.size() - 1);
        for (int i = 0; i < m; i++) send_beat(beats[i]);
        cfg = random_inject(1'b0);
        arm(cfg);
        model_flip(frame, slot, tile, c, m, cfg);
        for (int i = m; i < beats.size(); i++) send_beat(beats[i]);
      end else if (kind < 30) begin
        // Continuous over a run of words
        ecc_inject_t cfg;
        int m;
        int len;
        m = $urandom_range(beats.size() - 41);
        len = $urandom_range(40, 1);
        for (int i = 0; i < m; i++) send_beat(beats[i]);
        cfg = random_inject(1'b1);
        arm(cfg);
        for (int i = m; i < m + len; i++) begin
          send_beat(beats[i]);
          model_flip(frame, slot, tile, c, i, cfg);
        end
        arm('0);
        for (int i = m + len; i < beats.size(); i++) send_beat(beats[i]);
      end else begin
        foreach (beats[i]) send_beat(beats[i]);
      end
    end
  endtask

  task automatic check_ecc_frame(int f);
    check_frame(f, 1);
    if (front_done_count[f] != 1) fail($sformatf("front done of frame %0d", f));
    if (last_err[f%2].ecc_double != frame_double[f]) begin
      fail($sformatf("frame %0d ecc_double %0b expected %0b", f, last_err[f%2].ecc_double,
                     frame_double[f]));
    end
  endtask

  // Frames 0 and 1 back to back on both slots, then frame 2 on slot 0 again
  task automatic run_ecc();
    for (int f = 0; f < 3; f++) begin
      claim_slot(f % 2, f);
      frame_double[f] = 1'b0;
      send_ecc_frame(f, f % 2, f * (CHIRPS / TILE_CHIRPS));
      if (f == 1) begin
        wait_idle();
        check_ecc_frame(0);
        check_ecc_frame(1);
        sample_flip.delete();
      end
    end
    wait_idle();
    check_ecc_frame(2);
    if (got_corrected != want_corrected) begin
      fail($sformatf("%0d corrected words, expected %0d", got_corrected, want_corrected));
    end
    if (got_uncorrectable != want_uncorrectable) begin
      fail($sformatf("%0d uncorrectable words, expected %0d", got_uncorrectable,
                     want_uncorrectable));
    end
    if (got_injected != shots_armed) begin
      fail($sformatf("%0d single-shot injections reported, %0d armed", got_injected, shots_armed));
    end
    want_double_addr.sort();
    got_double_addr.sort();
    if (got_double_addr != want_double_addr) begin
      fail($sformatf("uncorrectable addresses %p, expected %p", got_double_addr, want_double_addr));
    end
    $display("ECC: %0d corrected, %0d uncorrectable words", got_corrected, got_uncorrectable);
  endtask

  // CHECKS
  task automatic check_frame(int frame, bit expect_all, int chirps = CHIRPS,
                             longint plane = PLANE);
    int slot;
    int missing = 0;
    int wrong = 0;
    int written = 0;
    slot = frame_slot[frame];
    for (int c = 0; c < chirps; c++) begin
      for (int x = 0; x < NUM_RX; x++) begin
        for (int r = 0; r < N; r++) begin
          longint key;
          key = longint'(sample_addr(slot, c, x, r, plane));
          if (mem_writes.exists(key)) begin
            if (mem_writes[key] != 1) begin
              if (wrong++ < 5)
                fail($sformatf(
                     "frame %0d chirp %0d ch %0d bin %0d written %0d times",
                     frame,
                     c,
                     x,
                     r,
                     mem_writes[key]
                     ));
            end else if (mem[key] != expected_sample(key, frame, c, x, r)) begin
              if (wrong++ < 5)
                fail($sformatf(
                     "frame %0d chirp %0d ch %0d bin %0d: %08h expected %08h",
                     frame,
                     c,
                     x,
                     r,
                     mem[key],
                     expected_sample(
                         key, frame, c, x, r
                     )
                     ));
            end
            mem_writes.delete(key);
            written++;
          end else if (expect_all) begin
            if (missing++ < 5)
              fail($sformatf("frame %0d chirp %0d ch %0d bin %0d never written", frame, c, x, r));
          end
        end
      end
    end
    $display("frame %0d checked, %0d samples written, %0d missing, %0d wrong", frame, written,
             missing, wrong);
  endtask

  task automatic wait_idle();
    int quiet = 0;
    flush_input();
    while (quiet < 200) begin
      @(posedge clk);
      quiet = (bursts.size() == 0 && dones.size() == 0 && !req_valid) ? quiet + 1 : 0;
    end
  endtask

  // COMPRESSED FRAMES
  // Expected blocks come from the block format of the specification. Block b
  // of a row holds chirps b * BLOCK_CHIRPS on, channel j of the block being
  // channel j mod NUM_RX of chirp b * BLOCK_CHIRPS + j / NUM_RX.
  localparam int unsigned L_LOG2_C = 3;  // whole compressed tiles in every build
  localparam int unsigned CHIRPS_C = NUM_TX << L_LOG2_C;
  localparam int unsigned BLOCK_CHIRPS = 16 / NUM_RX;
  localparam int unsigned BLOCKS_C = CHIRPS_C / BLOCK_CHIRPS;  // blocks per row
  localparam int unsigned TILE_CHIRPS_C = 128 / NUM_RX;
  localparam longint unsigned PLANE_C = longint'(CHIRPS_C) * NUM_RX * 2;

  bit          clip_frame    [int];  // frames whose samples may reach the clip range
  bit          want_overflow [int];
  logic [31:0] comp_flip     [longint];  // by sample_key
  int          input_stalls = 0;

  always @(posedge clk) if (rst_n && in_valid && !in_ready) input_stalls++;

  function automatic longint sample_key(int frame, int chirp, int x, int bin);
    return ((longint'(frame) * 4096 + chirp) * 16 + x) * 1024 + bin;
  endfunction

  // Each block and bin gets its own magnitude, from full scale down to zero
  function automatic logic [31:0] comp_sample(int frame, int chirp, int x, int bin);
    logic [31:0] h;
    int shift;
    int c[2];
    h = sample_of(frame, chirp, x, bin);
    shift = int'(sample_of(frame + 1000, chirp / BLOCK_CHIRPS, 99, bin) % 12);
    for (int k = 0; k < 2; k++) begin
      c[k] = shift == 11 ? 0 : int'($signed(h[16*k+:16])) >>> shift;
      if (!clip_frame.exists(frame) && c[k] >= 32256) c[k] -= 1024;
    end
    return {16'(c[1]), 16'(c[0])};
  endfunction

  function automatic int round_shift(int x, int s);
    if (s == 0) return x;
    return (x + (1 << (s - 1)) - 1 + ((x >>> s) & 1)) >>> s;
  endfunction

  function automatic logic [255:0] encode_block(int comp[32], output bit clip);
    logic [255:0] word;
    int e;
    e = 9;
    for (int t = 9; t >= 0; t--) begin
      bit fits = 1'b1;
      foreach (comp[k]) begin
        int m = round_shift(comp[k], t);
        if (m < -64 || m > 63) fits = 1'b0;
      end
      if (fits) e = t;
    end
    word = '0;
    word[3:0] = 4'(e);
    clip = 1'b0;
    foreach (comp[k]) begin
      int m = round_shift(comp[k], e);
      if (m > 63) begin
        m = 63;
        clip = 1'b1;
      end
      word[4+7*k+:7] = 7'(m);
    end
    return word;
  endfunction

  logic [255:0] block_flip[longint];  // by sample_key of the block's first channel

  function automatic logic [255:0] expected_block(int frame, int block, int bin, output bit clip);
    int comp[32];
    longint first;
    first = sample_key(frame, block * BLOCK_CHIRPS, 0, bin);
    for (int j = 0; j < 16; j++) begin
      int chirp;
      int x;
      logic [31:0] s;
      longint key;
      chirp = block * BLOCK_CHIRPS + j / NUM_RX;
      x = j % NUM_RX;
      key = sample_key(frame, chirp, x, bin);
      s = comp_sample(frame, chirp, x, bin) ^ (comp_flip.exists(key) ? comp_flip[key] : 32'h0);
      comp[2*j] = int'($signed(s[15:0]));
      comp[2*j+1] = int'($signed(s[31:16]));
    end
    return encode_block(comp, clip) ^ (block_flip.exists(first) ? block_flip[first] : '0);
  endfunction

  function automatic bin_beat_t comp_beat(int frame, int slot, int chirp, int chirps, int m);
    bin_beat_t b;
    int j;
    int p;
    j = m / N;
    p = m % N;
    b = '0;
    b.desc.frame = FRAME_W'(frame);
    b.desc.slot = 1'(slot);
    b.desc.chirp = CHIRP_W'(chirp);
    b.desc.loop = LOOP_W'(chirp / NUM_TX);
    b.desc.tx = TX_W'(chirp % NUM_TX);
    b.desc.n_log2 = NLOG2_W'(N_LOG2);
    b.desc.last_chirp = chirp == chirps - 1;
    b.pair = PAIR_W'(j);
    b.bin = RANGE_W'(bitrev(p, N_LOG2));
    b.last = j == NUM_PAIRS - 1 && p == N - 1;
    b.sample[0] = comp_sample(frame, chirp, 2 * j, int'(b.bin));
    b.sample[1] = comp_sample(frame, chirp, 2 * j + 1, int'(b.bin));
    return b;
  endfunction

  task automatic send_comp_frame(int frame, int slot, int chirps = CHIRPS_C, int first = 0);
    for (int c = first; c < first + chirps; c++) begin
      for (int m = 0; m < NUM_PAIRS * N; m++) send_beat(comp_beat(frame, slot, c, CHIRPS_C, m));
    end
  endtask

  task automatic set_profile(int slot, int frame, bit compress);
    ctx[slot].frame = FRAME_W'(frame);
    ctx[slot].prof.compress = compress;
    ctx[slot].prof.l_log2 = NLOG2_W'(compress ? L_LOG2_C : L_LOG2);
  endtask

  // Every block of the frame is written once, or none of an aborted frame's
  // blocks is written twice or wrong
  task automatic check_comp_frame(int frame, bit expect_all, int blocks = BLOCKS_C,
                                  longint plane = PLANE_C);
    int slot;
    int missing = 0;
    int wrong = 0;
    int written = 0;
    bit any_clip = 1'b0;
    slot = frame_slot[frame];
    for (int r = 0; r < N; r++) begin
      for (int b = 0; b < blocks; b++) begin
        logic [255:0] want;
        logic [255:0] got;
        bit clip;
        int seen = 0;
        longint base;
        want = expected_block(frame, b, r, clip);
        any_clip |= clip;
        base = longint'(cube_base[slot]) + longint'(r) * plane + longint'(b) * 32;
        got = 'x;
        for (int w = 0; w < 8; w++) begin
          longint key;
          key = base + 4 * w;
          if (mem_writes.exists(key)) begin
            seen++;
            if (mem_writes[key] != 1 && wrong++ < 5) begin
              fail($sformatf("frame %0d bin %0d block %0d word %0d written %0d times", frame, r, b,
                             w, mem_writes[key]));
            end
            got[32*w+:32] = mem[key];
            mem_writes.delete(key);
          end
        end
        if (seen == 8) begin
          written++;
          if (got != want && wrong++ < 5) begin
            fail($sformatf("frame %0d bin %0d block %0d: %064h expected %064h", frame, r, b, got,
                           want));
          end
        end else if (seen != 0 || expect_all) begin
          if (missing++ < 5) begin
            fail($sformatf("frame %0d bin %0d block %0d: %0d of 8 words written", frame, r, b,
                           seen));
          end
        end
      end
    end
    want_overflow[frame] = any_clip;
    $display("frame %0d checked, %0d blocks written, %0d missing, %0d wrong, clip %0b", frame,
             written, missing, wrong, any_clip);
  endtask

  task automatic check_comp_done(int frame, int blocks = BLOCKS_C, longint plane = PLANE_C);
    check_comp_frame(frame, 1, blocks, plane);
    if (!front_done_count.exists(frame) || front_done_count[frame] != 1) begin
      fail($sformatf("front done of frame %0d", frame));
    end
    if (last_err[frame_slot[frame]].range_overflow != want_overflow[frame]) begin
      fail($sformatf("frame %0d range_overflow %0b expected %0b", frame,
                     last_err[frame_slot[frame]].range_overflow, want_overflow[frame]));
    end
  endtask

  task automatic run_compress();
    // Two compressed frames back to back at full input rate with a fast
    // write client, which must take every beat as it comes
    in_gap_percent = 0;
    req_ready_percent = 100;
    pop_percent = 100;
    clip_frame[1] = 1'b1;
    claim_slot(0, 0);
    set_profile(0, 0, 1'b1);
    claim_slot(1, 1);
    set_profile(1, 1, 1'b1);
    input_stalls = 0;
    send_comp_frame(0, 0);
    send_comp_frame(1, 1);
    wait_idle();
    if (input_stalls != 0) fail($sformatf("%0d input stalls at full rate", input_stalls));
    check_comp_done(0);
    check_comp_done(1);
    if (want_overflow[0]) fail("frame 0 was meant to stay clear of clips");
    if (!want_overflow[1]) fail("frame 1 was meant to clip");

    // Aborted compressed frame, then a good one on the same slot, under a
    // slower and random write client
    in_gap_percent = 10;
    req_ready_percent = 70;
    pop_percent = 80;
    claim_slot(0, 2);
    set_profile(0, 2, 1'b1);
    send_comp_frame(2, 0, CHIRPS_C / 2 + 1);
    send_abort(2, 0);
    send_comp_frame(2, 0, 3, CHIRPS_C / 2 + 1);
    wait_idle();
    if (!abort_done_count.exists(2) || abort_done_count[2] != 1) fail("abort done of frame 2");
    if (front_done_count.exists(2)) fail("front done for aborted frame 2");
    check_comp_frame(2, 0);
    claim_slot(0, 3);
    set_profile(0, 3, 1'b1);
    send_comp_frame(3, 0);
    wait_idle();
    check_comp_done(3);

    // Compressed then raw with no gap between them, then raw then compressed
    in_gap_percent = 0;
    claim_slot(1, 4);
    set_profile(1, 4, 1'b1);
    send_comp_frame(4, 1);
    claim_slot(0, 5);
    set_profile(0, 5, 1'b0);
    send_frame(5, 0, CHIRPS);
    wait_idle();
    check_comp_done(4);
    check_frame(5, 1);
    if (front_done_count[5] != 1) fail("front done of frame 5");
    if (last_err[0] != '0) fail($sformatf("frame 5 flags %h", last_err[0]));
    claim_slot(1, 6);
    set_profile(1, 6, 1'b0);
    send_frame(6, 1, CHIRPS);
    claim_slot(0, 7);
    set_profile(0, 7, 1'b1);
    send_comp_frame(7, 0);
    wait_idle();
    check_frame(6, 1);
    if (front_done_count[6] != 1) fail("front done of frame 6");
    check_comp_done(7);
    if (mem_writes.size() != 0) fail($sformatf("%0d stray words written", mem_writes.size()));

    // Reset while a compressed frame streams, then a compressed frame from
    // the first cycle after it
    claim_slot(0, 8);
    set_profile(0, 8, 1'b1);
    send_comp_frame(8, 0, 2 * TILE_CHIRPS_C);
    begin
      int start_bursts;
      start_bursts = bursts_total;
      while (bursts_total < start_bursts + 20) @(posedge clk);
    end
    rst_n <= 1'b0;
    @(posedge clk);
    in_queue.delete();
    bursts.delete();
    dones.delete();
    outstanding = '{0, 0};
    slot_free = '{1'b1, 1'b1};
    err_seen = '{1'b0, 1'b0};
    repeat (3) @(posedge clk);
    mem.delete();
    mem_writes.delete();
    claim_slot(0, 9);
    set_profile(0, 9, 1'b1);
    send_comp_frame(9, 0);
    @(negedge clk);
    rst_n <= 1'b1;
    in_beat <= in_queue.pop_front();
    in_valid <= 1'b1;
    wait_idle();
    check_comp_done(9);
    if (mem_writes.size() != 0) fail($sformatf("%0d stray words written", mem_writes.size()));
  endtask

  // Single shots into staging words, each armed ahead of a pair in positions
  // 0 to 6 with no block in flight, so the staging write takes it
  task automatic send_comp_ecc_frame(int frame, int slot);
    for (int c = 0; c < CHIRPS_C; c++) begin
      int m;
      int pair;
      int position;
      m = $urandom_range(NUM_PAIRS * N - 1);
      pair = m / N;
      position = (c % BLOCK_CHIRPS) * NUM_PAIRS + pair;
      if ($urandom_range(99) < 25 && position != 7) begin
        ecc_inject_t cfg;
        int bin;
        logic [63:0] mask;
        for (int i = 0; i < m; i++) send_beat(comp_beat(frame, slot, c, CHIRPS_C, i));
        flush_input();
        repeat (8) @(posedge clk);
        cfg = random_inject(1'b0);
        ecc_inject <= cfg;
        shots_armed++;
        @(posedge clk);
        bin = bitrev(m % N, N_LOG2);
        mask = '0;
        if (int'(cfg.bit_a) < 64) mask[cfg.bit_a] = 1'b1;
        if (cfg.two_bits && int'(cfg.bit_b) < 64) mask[cfg.bit_b] = 1'b1;
        if (cfg.two_bits) begin
          frame_double[frame] = 1'b1;
          want_uncorrectable++;
          want_double_addr.push_back(((8 + position) << TILE_ADDR_W) | bin);
          for (int k = 0; k < 2; k++) comp_flip[sample_key(frame, c, 2 * pair + k, bin)] = mask[32*k+:32];
        end else begin
          want_corrected++;
        end
        for (int i = m; i < NUM_PAIRS * N; i++) send_beat(comp_beat(frame, slot, c, CHIRPS_C, i));
      end else begin
        for (int i = 0; i < NUM_PAIRS * N; i++) send_beat(comp_beat(frame, slot, c, CHIRPS_C, i));
      end
    end
  endtask

  function automatic int position_of(bin_beat_t b);
    return (int'(b.desc.chirp) % BLOCK_CHIRPS) * NUM_PAIRS + int'(b.pair);
  endfunction

  // A double shot armed for the cycle after the last pair of a block stream,
  // where the first pair of the next block is written into the staging while
  // blocks still go into the tile buffer. The tile word takes the shot.
  task automatic tie_shot(int frame, int tiles_before);
    ecc_inject_t cfg;
    bin_beat_t   last_beat;
    bit          tie;
    forever begin
      @(negedge clk);
      if (in_valid && in_ready && int'(in_beat.desc.frame) == frame && position_of(in_beat) == 7 &&
          int'(in_beat.bin) == bitrev(N - 1, N_LOG2) && in_queue.size() != 0 &&
          position_of(in_queue[0]) == 0 && int'(in_beat.desc.chirp) >= TILE_CHIRPS_C) begin
        break;
      end
    end
    last_beat = in_beat;
    cfg = random_inject(1'b0);
    cfg.two_bits = 1'b1;
    cfg.bit_a = ECC_BIT_W'($urandom_range(63));
    do cfg.bit_b = ECC_BIT_W'($urandom_range(63)); while (cfg.bit_b == cfg.bit_a);
    @(posedge clk);
    ecc_inject <= cfg;
    shots_armed++;
    @(negedge clk);
    tie = in_valid && in_ready && position_of(in_beat) != 7 && u_dut.block_write;
    if (!tie) fail("no tile write and staging write in the armed cycle");
    // The block is one of the last stream and its tile is known from the
    // chirp, tiles being filled alternately from tile 0 after reset
    wait (ecc_event.uncorrectable != 0);
    @(posedge clk);
    @(negedge clk);
    begin
      int addr;
      int bank;
      int bin;
      int j;
      int tile;
      logic [255:0] mask;
      addr = got_double_addr[$];
      bank = addr >> TILE_ADDR_W;
      bin = (addr & ((1 << TILE_ADDR_W) - 1)) >> 3;
      j = (int'(last_beat.desc.chirp) % TILE_CHIRPS_C) / BLOCK_CHIRPS;
      tile = (tiles_before + int'(last_beat.desc.chirp) / TILE_CHIRPS_C) % 2;
      want_uncorrectable++;
      want_double_addr.push_back(((tile * 4) << TILE_ADDR_W) | (bin << 3) | j);
      frame_double[frame] = 1'b1;
      mask = '0;
      mask[cfg.bit_a] = 1'b1;
      mask[cfg.bit_b] = 1'b1;
      block_flip[sample_key(frame, int'(last_beat.desc.chirp) / BLOCK_CHIRPS * BLOCK_CHIRPS, 0,
                            bin)] = mask;
      if (bank >= 8) fail($sformatf("shot went into staging bank %0d", bank));
    end
  endtask

  // One double shot into the staging word of bin 0 of a pair stream. Bin 0
  // comes first in the stream of pair position 7 too, so the block that reads
  // the word is the first one out after the positions 0 to 6 of its block,
  // with no block write in the cycles before it. This is the frame's only
  // uncorrectable read, so its ecc_double comes from that block alone.
  task automatic send_comp_gap_frame(int frame, int slot);
    int chirp;
    int pair;
    int position;
    chirp = $urandom_range(CHIRPS_C - 1);
    pair = $urandom_range(NUM_PAIRS - 1);
    position = (chirp % BLOCK_CHIRPS) * NUM_PAIRS + pair;
    if (position == 7) begin
      pair--;
      position--;
    end
    for (int c = 0; c < CHIRPS_C; c++) begin
      for (int i = 0; i < NUM_PAIRS * N; i++) begin
        if (c == chirp && i == pair * N) begin
          ecc_inject_t cfg;
          logic [63:0] mask;
          flush_input();
          repeat (8) @(posedge clk);
          cfg = random_inject(1'b0);
          cfg.two_bits = 1'b1;
          ecc_inject <= cfg;
          shots_armed++;
          @(posedge clk);
          mask = '0;
          if (int'(cfg.bit_a) < 64) mask[cfg.bit_a] = 1'b1;
          if (int'(cfg.bit_b) < 64) mask[cfg.bit_b] = 1'b1;
          frame_double[frame] = 1'b1;
          want_uncorrectable++;
          want_double_addr.push_back((8 + position) << TILE_ADDR_W);
          for (int k = 0; k < 2; k++) begin
            comp_flip[sample_key(frame, c, 2 * pair + k, 0)] = mask[32*k+:32];
          end
        end
        send_beat(comp_beat(frame, slot, c, CHIRPS_C, i));
      end
    end
  endtask

  task automatic check_comp_ecc_frame(int f);
    check_comp_done(f);
    if (last_err[frame_slot[f]].ecc_double != frame_double[f]) begin
      fail($sformatf("frame %0d ecc_double %0b expected %0b", f, last_err[frame_slot[f]].ecc_double,
                     frame_double[f]));
    end
  endtask

  task automatic run_compress_ecc();
    for (int f = 0; f < 2; f++) begin
      claim_slot(f % 2, f);
      set_profile(f % 2, f, 1'b1);
      frame_double[f] = 1'b0;
      send_comp_ecc_frame(f, f % 2);
    end
    wait_idle();
    check_comp_ecc_frame(0);
    check_comp_ecc_frame(1);
    in_gap_percent = 0;
    claim_slot(0, 2);
    set_profile(0, 2, 1'b1);
    frame_double[2] = 1'b0;
    send_comp_frame(2, 0);
    tie_shot(2, 2 * CHIRPS_C / TILE_CHIRPS_C);
    wait_idle();
    check_comp_ecc_frame(2);
    claim_slot(1, 3);
    set_profile(1, 3, 1'b1);
    frame_double[3] = 1'b0;
    send_comp_gap_frame(3, 1);
    wait_idle();
    check_comp_ecc_frame(3);
    if (got_corrected != want_corrected) begin
      fail($sformatf("%0d corrected words, expected %0d", got_corrected, want_corrected));
    end
    if (got_uncorrectable != want_uncorrectable) begin
      fail($sformatf("%0d uncorrectable words, expected %0d", got_uncorrectable,
                     want_uncorrectable));
    end
    if (got_injected != shots_armed) begin
      fail($sformatf("%0d single-shot injections reported, %0d armed", got_injected, shots_armed));
    end
    if (want_corrected == 0 || want_uncorrectable == 0) fail("no single or no double injection made");
    want_double_addr.sort();
    got_double_addr.sort();
    if (got_double_addr != want_double_addr) begin
      fail($sformatf("uncorrectable addresses %p, expected %p", got_double_addr, want_double_addr));
    end
    $display("ECC: %0d corrected, %0d uncorrectable words", got_corrected, got_uncorrectable);
  endtask

  // DOPPLER-DIVISION MIMO FRAMES
  // L chirps, one per loop, all in transmit slot 0. A plane holds
  // L * NUM_RX samples, 512 bytes raw and 256 compressed at L = 32 in rx4.
  localparam int unsigned L_LOG2_D = 5;
  localparam int unsigned CHIRPS_D = 1 << L_LOG2_D;
  localparam longint unsigned PLANE_D = longint'(CHIRPS_D) * NUM_RX * 4;
  localparam longint unsigned PLANE_D_C = PLANE_D / 2;
  localparam int unsigned BLOCKS_D = CHIRPS_D / BLOCK_CHIRPS;

  task automatic set_ddm_profile(int slot, int frame, bit compress);
    ctx[slot].frame = FRAME_W'(frame);
    ctx[slot].prof.compress = compress;
    ctx[slot].prof.l_log2 = NLOG2_W'(L_LOG2_D);
    ctx[slot].prof.mimo = MIMO_DDM;
  endtask

  task automatic set_tdm_profile(int slot, int frame, bit compress);
    set_profile(slot, frame, compress);
    ctx[slot].prof.mimo = MIMO_TDM;
  endtask

  function automatic bin_beat_t ddm_beat(int frame, int slot, int chirp, int m, bit compress);
    bin_beat_t b;
    b = comp_beat(frame, slot, chirp, CHIRPS_D, m);
    b.desc.loop = LOOP_W'(chirp);
    b.desc.tx = '0;
    if (!compress) begin
      b.sample[0] = sample_of(frame, chirp, 2 * int'(b.pair), int'(b.bin));
      b.sample[1] = sample_of(frame, chirp, 2 * int'(b.pair) + 1, int'(b.bin));
    end
    return b;
  endfunction

  task automatic send_ddm_frame(int frame, int slot, bit compress, int chirps = CHIRPS_D);
    for (int c = 0; c < chirps; c++) begin
      for (int m = 0; m < NUM_PAIRS * N; m++) send_beat(ddm_beat(frame, slot, c, m, compress));
    end
  endtask

  task automatic check_ddm_done(int frame, bit compress);
    if (compress) begin
      check_comp_done(frame, BLOCKS_D, PLANE_D_C);
    end else begin
      check_frame(frame, 1, CHIRPS_D, PLANE_D);
      if (!front_done_count.exists(frame) || front_done_count[frame] != 1) begin
        fail($sformatf("front done of frame %0d", frame));
      end
      if (last_err[frame_slot[frame]] != '0) begin
        fail($sformatf("frame %0d flags %h", frame, last_err[frame_slot[frame]]));
      end
    end
  endtask

  // Bursts of one frame are 8 beats, one tile of a plane each
  task automatic expect_bursts(int bursts_before, int frames_raw, int frames_compressed, string what);
    longint want;
    want = (longint'(N) * (frames_raw * PLANE_D + frames_compressed * PLANE_D_C)) / 256;
    if (longint'(bursts_total - bursts_before) != want) begin
      fail($sformatf("%s: %0d bursts, expected %0d", what, bursts_total - bursts_before, want));
    end
  endtask

  task automatic run_ddm();
    int bursts_before;

    // Raw and compressed frames back to back at full input rate
    in_gap_percent = 0;
    req_ready_percent = 100;
    pop_percent = 100;
    bursts_before = bursts_total;
    claim_slot(0, 0);
    set_ddm_profile(0, 0, 1'b0);
    claim_slot(1, 1);
    set_ddm_profile(1, 1, 1'b1);
    send_ddm_frame(0, 0, 1'b0);
    send_ddm_frame(1, 1, 1'b1);
    wait_idle();
    check_ddm_done(0, 1'b0);
    check_ddm_done(1, 1'b1);
    expect_bursts(bursts_before, 1, 1, "frames 0 and 1");
    if (mem_writes.size() != 0) fail($sformatf("%0d stray words written", mem_writes.size()));

    // TDM then DDM with no gap between them, raw and compressed, under a
    // random write client
    in_gap_percent = 10;
    req_ready_percent = 70;
    pop_percent = 80;
    claim_slot(0, 2);
    set_tdm_profile(0, 2, 1'b0);
    send_frame(2, 0, CHIRPS);
    claim_slot(1, 3);
    set_ddm_profile(1, 3, 1'b0);
    send_ddm_frame(3, 1, 1'b0);
    wait_idle();
    check_frame(2, 1);
    if (front_done_count[2] != 1) fail("front done of frame 2");
    check_ddm_done(3, 1'b0);
    claim_slot(0, 4);
    set_tdm_profile(0, 4, 1'b1);
    send_comp_frame(4, 0);
    claim_slot(1, 5);
    set_ddm_profile(1, 5, 1'b1);
    send_ddm_frame(5, 1, 1'b1);
    wait_idle();
    check_comp_done(4);
    check_ddm_done(5, 1'b1);
    if (mem_writes.size() != 0) fail($sformatf("%0d stray words written", mem_writes.size()));

    // DDM then TDM, compressed then raw
    claim_slot(0, 6);
    set_ddm_profile(0, 6, 1'b1);
    send_ddm_frame(6, 0, 1'b1);
    claim_slot(1, 7);
    set_tdm_profile(1, 7, 1'b0);
    send_frame(7, 1, CHIRPS);
    wait_idle();
    check_ddm_done(6, 1'b1);
    check_frame(7, 1);
    if (front_done_count[7] != 1) fail("front done of frame 7");

    // Aborted DDM frame, then a good one on the same slot
    claim_slot(0, 8);
    set_ddm_profile(0, 8, 1'b0);
    send_ddm_frame(8, 0, 1'b0, CHIRPS_D / 2 + 1);
    send_abort(8, 0);
    wait_idle();
    if (!abort_done_count.exists(8) || abort_done_count[8] != 1) fail("abort done of frame 8");
    if (front_done_count.exists(8)) fail("front done for aborted frame 8");
    check_frame(8, 0, CHIRPS_D, PLANE_D);
    claim_slot(0, 9);
    set_ddm_profile(0, 9, 1'b0);
    send_ddm_frame(9, 0, 1'b0);
    wait_idle();
    check_ddm_done(9, 1'b0);
    if (mem_writes.size() != 0) fail($sformatf("%0d stray words written", mem_writes.size()));
  endtask

  // ABORTED FRAMES ON A REUSED SLOT
  // Two frames of slot 0 are aborted one after the other, and a chirp of each
  // comes only after the slot has been granted to a third frame, as chirps
  // still in the range path do. The late chirps carry a flag, which the third
  // frame must not report.
  task automatic send_reuse_chirp(int frame, int chirp, bit compress, err_flags_t err);
    if (compress) begin
      for (int m = 0; m < NUM_PAIRS * N; m++) begin
        bin_beat_t b;
        b = comp_beat(frame, 0, chirp, CHIRPS_C, m);
        b.desc.err = err;
        send_beat(b);
      end
    end else begin
      send_chirp(frame, 0, chirp, err);
    end
  endtask

  task automatic check_reuse_aborted(int frame, bit compress);
    if (compress) begin
      check_comp_frame(frame, 0);
    end else begin
      check_frame(frame, 0);
    end
    if (!abort_done_count.exists(frame) || abort_done_count[frame] != 1) begin
      fail($sformatf("abort done of frame %0d", frame));
    end
    if (front_done_count.exists(frame)) fail($sformatf("front done for aborted frame %0d", frame));
    if (mem_writes.size() != 0) fail($sformatf("%0d stray words written", mem_writes.size()));
  endtask

  task automatic run_abort_reuse(bit compress);
    int         first;
    int         late;  // chirp of the first frame that comes late
    err_flags_t flagged;
    first = compress ? 20 : 10;
    late = compress ? 2 * BLOCK_CHIRPS - 1 : TILE_CHIRPS + 1;
    flagged = '0;
    flagged.chirp_short = 1'b1;

    // First frame, aborted after a whole tile with chirp late still to come
    claim_slot(0, first);
    set_profile(0, first, compress);
    for (int c = 0; c < late; c++) send_reuse_chirp(first, c, compress, '0);
    flush_input();
    send_abort(first, 0);

    // Second frame on the freed slot, aborted after one chirp
    claim_slot(0, first + 1);
    set_profile(0, first + 1, compress);
    check_reuse_aborted(first, compress);
    send_reuse_chirp(first + 1, 0, compress, '0);
    flush_input();
    send_abort(first + 1, 0);

    // Good frame behind the late chirps of both
    claim_slot(0, first + 2);
    set_profile(0, first + 2, compress);
    check_reuse_aborted(first + 1, compress);
    send_reuse_chirp(first, late, compress, flagged);
    send_reuse_chirp(first + 1, 1, compress, flagged);
    if (compress) begin
      send_comp_frame(first + 2, 0);
    end else begin
      send_frame(first + 2, 0, CHIRPS);
    end
    wait_idle();
    if (compress) begin
      check_comp_done(first + 2);
    end else begin
      check_frame(first + 2, 1);
      if (front_done_count[first+2] != 1) fail($sformatf("front done of frame %0d", first + 2));
    end
    if (last_err[0] != '0) fail($sformatf("frame %0d flags %h", first + 2, last_err[0]));
    if (mem_writes.size() != 0) fail($sformatf("%0d stray words written", mem_writes.size()));
  endtask

  // MAIN
  initial begin
    err_flags_t want;
    ecc_inject = '0;
    in_beat = '0;
    grant = 1'b0;
    grant_slot = 1'b0;
    abort = 1'b0;
    abort_slot = 1'b0;
    abort_frame = '0;
    ctx = '0;
    cube_base[0] = 40'h01_0000_0000;
    cube_base[1] = 40'h02_0040_0000;
    for (int s = 0; s < 2; s++) begin
      ctx[s].cube_base   = cube_base[s];
      ctx[s].prof.n_log2 = NLOG2_W'(N_LOG2);
      ctx[s].prof.l_log2 = NLOG2_W'(L_LOG2);
    end
    process::self().srandom(32'd7);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if ($test$plusargs("compress") || $test$plusargs("ecc") || $test$plusargs("ddm") ||
        $test$plusargs("abort_reuse")) begin
      if ($test$plusargs("abort_reuse")) begin
        run_abort_reuse($test$plusargs("compress"));
      end else if ($test$plusargs("ddm")) begin
        run_ddm();
      end else if ($test$plusargs("compress") && $test$plusargs("ecc")) begin
        run_compress_ecc();
      end else if ($test$plusargs("compress")) begin
        run_compress();
      end else begin
        run_ecc();
      end
      if (errors == 0) begin
        $display("TEST PASSED");
      end else begin
        $display("TEST FAILED with %0d errors", errors);
      end
      $finish;
    end

    // Two frames back to back on both slots, one chirp flagged short
    claim_slot(0, 0);
    send_frame(0, 0, CHIRPS, 7);
    claim_slot(1, 1);
    send_frame(1, 1, CHIRPS);
    wait_idle();
    check_frame(0, 1);
    check_frame(1, 1);
    if (front_done_count[0] != 1 || front_done_count[1] != 1) fail("front done of frames 0 and 1");
    want = '0;
    want.range_overflow = 1'b1;
    if (last_err[1] != want) fail($sformatf("frame 1 flags %h", last_err[1]));

    want = '0;
    want.chirp_short = 1'b1;
    if (last_err[0] != want) fail($sformatf("frame 0 flags %h", last_err[0]));

    // Abort in mid-frame, with later chirps of the frame still arriving
    claim_slot(0, 2);
    send_frame(2, 0, CHIRPS / 2 + 1);
    send_abort(2, 0);
    send_frame(2, 0, 3, -1, CHIRPS / 2 + 1);
    wait_idle();
    if (!abort_done_count.exists(2) || abort_done_count[2] != 1) fail("abort done of frame 2");
    if (front_done_count.exists(2)) fail("front done for aborted frame 2");
    check_frame(2, 0);
    claim_slot(0, 3);
    send_frame(3, 0, CHIRPS);
    wait_idle();
    check_frame(3, 1);
    if (front_done_count[3] != 1) fail("front done of frame 3");

    // Abort of a frame not seen yet, its chirps arriving afterwards
    claim_slot(1, 4);
    send_abort(4, 1);
    repeat (20) @(posedge clk);
    if (!abort_done_count.exists(4)) fail("abort done of an unseen frame");
    send_frame(4, 1, 4);
    wait_idle();
    check_frame(4, 0);
    claim_slot(1, 5);
    inject_error = 1'b1;
    send_frame(5, 1, CHIRPS);
    wait_idle();
    check_frame(5, 1);
    if (front_done_count[5] != 1) fail("front done of frame 5");
    if (!last_err[1].axi_error) fail("write error not flagged in frame 5");

    // Abort of the next frame while the previous one still drains under a
    // slow write client, then a full frame on the aborted slot
    inject_error = 1'b0;
    pop_percent  = 5;
    claim_slot(0, 6);
    send_frame(6, 0, CHIRPS);
    claim_slot(1, 7);
    send_frame(7, 1, TILE_CHIRPS + 1);
    // Abort once bursts of frame 7 are being requested ahead of the last
    // beats of frame 6
    while (!(u_dut.req_tile_q != u_dut.data_tile_q && u_dut.tile_state_q[u_dut.req_tile_q] == 2'd2 &&
             u_dut.tile_tag_q[u_dut.req_tile_q].frame == 16'd7)) begin
      @(posedge clk);
    end
    abort <= 1'b1;
    abort_slot <= 1'b1;
    abort_frame <= 16'd7;
    @(posedge clk);
    abort <= 1'b0;
    frame_aborted[7] = 1'b1;
    abort_cycle[7] = cycle;
    pop_percent = 80;
    claim_slot(1, 8);
    wait_idle();
    check_frame(6, 1);
    check_frame(7, 0);
    send_frame(8, 1, CHIRPS);
    wait_idle();
    check_frame(8, 1);
    if (front_done_count[6] != 1 || front_done_count[8] != 1) fail("front done of frames 6 and 8");

    if (mem_writes.size() != 0) fail($sformatf("%0d stray words written", mem_writes.size()));

    // Reset while a frame drains, then a frame from the first cycle after it
    claim_slot(0, 9);
    send_frame(9, 0, 2 * TILE_CHIRPS);
    begin
      int start_bursts;
      start_bursts = bursts_total;
      while (bursts_total < start_bursts + 20) @(posedge clk);
    end
    rst_n <= 1'b0;
    @(posedge clk);
    in_queue.delete();
    bursts.delete();
    dones.delete();
    outstanding = '{0, 0};
    slot_free = '{1'b1, 1'b1};
    err_seen = '{1'b0, 1'b0};
    repeat (3) @(posedge clk);
    mem.delete();
    mem_writes.delete();
    claim_slot(0, 10);
    send_frame(10, 0, CHIRPS);
    // Release between clock edges with the first beat already valid
    @(negedge clk);
    rst_n <= 1'b1;
    in_beat <= in_queue.pop_front();
    in_valid <= 1'b1;
    wait_idle();
    check_frame(10, 1);
    if (front_done_count[10] != 1) fail("front done of frame 10 after reset");
    if (mem_writes.size() != 0) fail($sformatf("%0d stray words written", mem_writes.size()));
    $display("%0d bursts", bursts_total);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
