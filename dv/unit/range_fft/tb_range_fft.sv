module tb_range_fft;
  import sgr_pkg::*;

  localparam int unsigned MAX_CHIRPS = 2048;
  localparam int unsigned MAX_BEATS = 1 << 22;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;  // plus two per beat
  localparam int unsigned CHIRP_CYCLES_MAX = 4100;  // 16 x 512 chirp at full rate
  localparam int unsigned RANGE_LOG2 = $clog2(RANGE_MAX);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // DUT
  frame_ctx_t [1:0] ctx;
  logic in_valid;
  logic in_ready;
  lane_beat_t in_beat;
  logic out_valid;
  logic out_ready;
  bin_beat_t out_beat;

  sgr_range_fft dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .ctx_i      (ctx),
    .in_valid_i (in_valid),
    .in_ready_o (in_ready),
    .in_i       (in_beat),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready),
    .out_o      (out_beat)
  );

  // VECTORS
  // Chirp word: [3:0] n_log2, [4] slot, [5] expected clip, [6] last chirp of
  // the frame, [31:16] error flags in, [41:32] range_scale, [63:48] frame.
  logic [31:0] meta[4];
  logic [63:0] chirp_words[MAX_CHIRPS];
  logic [63:0] in_words[MAX_BEATS];
  logic [63:0] out_words[MAX_BEATS];
  int unsigned num_chirps;
  int unsigned num_beats;
  int unsigned first_beat[MAX_CHIRPS];
  string dir;
  int dump;

  function automatic int unsigned size_log2(int unsigned c);
    return chirp_words[c][3:0];
  endfunction

  function automatic int unsigned frame_of(int unsigned c);
    return chirp_words[c][63:48];
  endfunction

  function automatic int unsigned chirp_beats(int unsigned c);
    return NUM_PAIRS << size_log2(c);
  endfunction

  function automatic int unsigned reverse(int unsigned value, int unsigned bits);
    int unsigned result;
    result = 0;
    for (int unsigned b = 0; b < bits; b++) begin
      result |= ((value >> b) & 1) << (bits - 1 - b);
    end
    return result;
  endfunction

  // Beat files hold 64-bit big-endian words.
  task automatic read_beats(string path, ref logic [63:0] words[MAX_BEATS]);
    int fd;
    int bytes;
    fd = $fopen(path, "rb");
    if (fd == 0) begin
      $fatal(1, "TEST FAILED: cannot open %s", path);
    end
    bytes = $fread(words, fd, 0, num_beats);
    $fclose(fd);
    if (bytes != 8 * num_beats) begin
      $fatal(1, "TEST FAILED: %0d bytes in %s, expected %0d", bytes, path, 8 * num_beats);
    end
  endtask

  function automatic chirp_desc_t descriptor(int unsigned c);
    chirp_desc_t desc;
    desc = '0;
    desc.frame = FRAME_W'(frame_of(c));
    desc.slot = chirp_words[c][4];
    desc.chirp = CHIRP_W'(c);
    desc.loop = LOOP_W'(c / NUM_TX);
    desc.tx = TX_W'(c % NUM_TX);
    desc.n_log2 = NLOG2_W'(size_log2(c));
    desc.last_chirp = chirp_words[c][6];
    desc.err = chirp_words[c][31:16];
    return desc;
  endfunction

  initial begin
    if (!$value$plusargs("vectors=%s", dir)) begin
      dir = ".";
    end
    $readmemh({dir, "/range_meta.hex"}, meta);
    num_chirps = meta[0];
    num_beats = meta[1];
    if (num_chirps == 0 || num_chirps > MAX_CHIRPS || num_beats > MAX_BEATS) begin
      $fatal(1, "TEST FAILED: bad vector files in %s", dir);
    end
    if (meta[2] != NUM_PAIRS || meta[3] != RANGE_LOG2) begin
      $fatal(1, "TEST FAILED: vectors for %0d pairs and %0d points, build has %0d and %0d",
             meta[2], 1 << meta[3], NUM_PAIRS, RANGE_MAX);
    end
    $readmemh({dir, "/range_chirp.hex"}, chirp_words, 0, num_chirps - 1);
    read_beats({dir, "/range_in.bin"}, in_words);
    read_beats({dir, "/range_out.bin"}, out_words);
    first_beat[0] = 0;
    for (int unsigned c = 1; c < num_chirps; c++) begin
      first_beat[c] = first_beat[c-1] + chirp_beats(c - 1);
    end
    // The energy check reads the dump. +no_dump leaves it out for long runs.
    dump = $test$plusargs("no_dump") ? 0 : $fopen({dir, "/range_dut.hex"}, "w");
  end

  // CLOCK COUNT AND WATCHDOG
  int unsigned cycle = 0;
  int unsigned stall_pct = 0;
  logic pattern = 1'b0;

  initial begin
    if (!$value$plusargs("stall=%d", stall_pct)) begin
      stall_pct = 0;
    end
    pattern = $test$plusargs("pattern");
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES + 2 * num_beats) begin
      $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
    end
  end

  // RESET UNDER TRAFFIC
  // With +reset_chirp=R +reset_beat=B the block is reset once it has taken B
  // beats of chirp R, and traffic resumes at chirp +resume_chirp=S, which must
  // start a frame. Beat 0 of chirp S is offered in the first cycle after reset.
  localparam int unsigned RESET_CYCLES = 5;

  int reset_chirp = -1;
  int unsigned reset_beat = 0;
  int unsigned resume_chirp = 0;
  logic mid_reset = 1'b0;  // the mid-traffic reset is asserted
  logic release_next = 1'b0;  // it ends at the next edge
  logic reset_done = 1'b0;

  // STALL PATTERN
  // With +pattern the random stalls give way to a fixed schedule on both
  // sides. Runs of 1 to 7 beats alternate with pauses of 1 to 3 cycles, so a
  // pause falls on every step phase of every stage, and every PAUSE_LONG_EVERY-th
  // pause lasts PAUSE_LONG cycles, longer than any transform.
  localparam int unsigned PAUSE_LONG = 600;
  localparam int unsigned PAUSE_LONG_EVERY = 97;

  typedef struct {
    int unsigned run_left;
    int unsigned pause_left;
    int unsigned pauses;
  } pause_t;

  pause_t in_pause = '{run_left: 1, pause_left: 0, pauses: 0};
  pause_t out_pause = '{run_left: 3, pause_left: 0, pauses: 0};

  function automatic pause_t pause_step(pause_t state, logic fire, int unsigned run_max);
    pause_t next;
    next = state;
    if (state.pause_left > 0) begin
      next.pause_left--;
    end else if (fire) begin
      if (state.run_left <= 1) begin
        next.pauses++;
        next.pause_left = (next.pauses % PAUSE_LONG_EVERY == 0) ? PAUSE_LONG : 1 + next.pauses % 3;
        next.run_left = 1 + next.pauses % run_max;
      end else begin
        next.run_left--;
      end
    end
    return next;
  endfunction

  always @(posedge clk) begin
    if (pattern && rst_n) begin
      in_pause  <= pause_step(in_pause, in_valid && in_ready, 7);
      out_pause <= pause_step(out_pause, out_valid && out_ready, 5);
    end
  end

  // Lane stalls with samples inside, by the parity of the step that waits on
  // the first shared delay line, and the longest stall.
  int unsigned stalls_even = 0;
  int unsigned stalls_odd = 0;
  int unsigned stall_run = 0;
  int unsigned stall_run_max = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (!dut.u_lanes.en && dut.u_lanes.flight_q != 0) begin
        if (dut.u_lanes.g_stage[0].u_stage.g_bfly[0].g_one_port.u_line.odd) begin
          stalls_odd <= stalls_odd + 1;
        end else begin
          stalls_even <= stalls_even + 1;
        end
        stall_run <= stall_run + 1;
        if (stall_run + 1 > stall_run_max) begin
          stall_run_max <= stall_run + 1;
        end
      end else begin
        stall_run <= 0;
      end
    end
  end

  function automatic logic offer_now();
    return pattern ? (in_pause.pause_left == 0) : ($urandom_range(99) >= stall_pct);
  endfunction

  // DRIVER
  // A frame's profile goes into its slot only after the frame that used the
  // slot before has left the FFT, as the frame sequencer guarantees.
  int unsigned drive_c = 0;
  int unsigned drive_b = 0;  // beat within the chirp
  int unsigned chirps_out = 0;
  logic drive_done = 1'b0;
  int unsigned accept_cycle[MAX_CHIRPS];
  logic accepted[MAX_CHIRPS];

  initial begin
    for (int unsigned c = 0; c < MAX_CHIRPS; c++) begin
      accepted[c] = 1'b0;
    end
  end

  function automatic logic slot_free(int unsigned c);
    for (int unsigned older = 0; older < c; older++) begin
      if (frame_of(older) + 2 == frame_of(c) && older >= chirps_out) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic offer(int unsigned c, int unsigned b);
    int unsigned n_log2;
    logic [63:0] word;
    n_log2 = size_log2(c);
    word = in_words[first_beat[c]+b];
    if (b == 0) begin
      ctx[chirp_words[c][4]].prof.n_log2 <= NLOG2_W'(n_log2);
      ctx[chirp_words[c][4]].prof.range_scale <= chirp_words[c][41:32];
    end
    in_valid <= offer_now();
    in_beat.desc <= descriptor(c);
    in_beat.pair <= PAIR_W'(b >> n_log2);
    in_beat.index <= RANGE_W'(b & ((1 << n_log2) - 1));
    in_beat.last <= (b == chirp_beats(c) - 1);
    in_beat.sample[0] <= word[31:0];
    in_beat.sample[1] <= word[63:32];
  endtask

  always @(posedge clk) begin
    if (mid_reset) begin
      drive_c <= resume_chirp;
      drive_b <= 0;
      if (release_next) begin
        offer(resume_chirp, 0);
        in_valid <= 1'b1;
      end else begin
        in_valid <= 1'b0;
      end
    end else if (!rst_n) begin
      in_valid <= 1'b0;
      in_beat <= '0;
      ctx <= '0;
    end else if (!drive_done) begin
      int unsigned c;
      int unsigned b;
      c = drive_c;
      b = drive_b;
      if (in_valid && in_ready) begin
        if (b == 0) begin
          accept_cycle[c] = cycle;
          accepted[c] = 1'b1;
        end
        b++;
        if (b == chirp_beats(c)) begin
          b = 0;
          c++;
        end
      end
      if (c == num_chirps) begin
        in_valid <= 1'b0;
        drive_done <= 1'b1;
      end else if (in_valid && !in_ready) begin
        in_valid <= 1'b1;
      end else if (b == 0 && (c == 0 || frame_of(c) != frame_of(c - 1)) && !slot_free(c)) begin
        in_valid <= 1'b0;
      end else begin
        offer(c, b);
      end
      drive_c <= c;
      drive_b <= b;
    end
  end

  // CHECKER
  int unsigned check_c = 0;
  int unsigned check_b = 0;
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned end_cycle[MAX_CHIRPS];

  always @(posedge clk) begin
    if (!rst_n) begin
      out_ready <= 1'b0;
    end else begin
      out_ready <= pattern ? (out_pause.pause_left == 0) : ($urandom_range(99) >= stall_pct);
    end
  end

  int unsigned checked_after_reset = 0;
  logic first_after_reset = 1'b0;  // first cycle out of the mid-traffic reset
  logic first_offered = 1'b0;

  always @(posedge clk) begin
    first_after_reset <= mid_reset && release_next;
    if (first_after_reset) begin
      first_offered <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (mid_reset) begin
      if (out_valid) begin
        errors++;
        if (errors <= 10) begin
          $display("output valid during reset at cycle %0d", cycle);
        end
      end
      check_c <= resume_chirp;
      check_b <= 0;
      chirps_out <= resume_chirp;
    end else if (rst_n && out_valid && out_ready) begin
      int unsigned c;
      int unsigned b;
      int unsigned n_log2;
      int unsigned k;
      logic chirp_last;
      bin_beat_t expected;
      logic [63:0] word;
      c = check_c;
      b = check_b;
      n_log2 = size_log2(c);
      k = b & ((1 << n_log2) - 1);
      chirp_last = (b == chirp_beats(c) - 1);
      word = out_words[first_beat[c]+b];
      expected.desc = descriptor(c);
      if (chirp_last && chirp_words[c][5]) begin
        expected.desc.err.range_overflow = 1'b1;
      end
      expected.pair = PAIR_W'(b >> n_log2);
      expected.bin = RANGE_W'(reverse(k, n_log2));
      expected.last = chirp_last;
      expected.sample[0] = word[31:0];
      expected.sample[1] = word[63:32];
      if (dump != 0) begin
        $fdisplay(dump, "%016x", {out_beat.sample[1], out_beat.sample[0]});
      end
      if (out_beat !== expected) begin
        errors++;
        if (errors <= 10) begin
          $display("mismatch chirp %0d (N %0d, range_scale %03x) beat %0d: pair %0d bin %0d last %0b err %04x data %016x, expected pair %0d bin %0d last %0b err %04x data %016x%s",
                   c, 1 << n_log2, chirp_words[c][41:32], b, out_beat.pair, out_beat.bin, out_beat.last,
                   out_beat.desc.err, {out_beat.sample[1], out_beat.sample[0]}, expected.pair,
                   expected.bin, expected.last, expected.desc.err, word,
                   (out_beat.desc == expected.desc) ? "" : ", descriptor differs");
        end
      end
      checked++;
      if (reset_done) begin
        checked_after_reset++;
      end
      b++;
      if (b == chirp_beats(c)) begin
        end_cycle[c] = cycle;
        b = 0;
        c++;
        chirps_out <= c;
      end
      check_c <= c;
      check_b <= b;
    end
  end

  initial begin
    void'($value$plusargs("reset_chirp=%d", reset_chirp));
    void'($value$plusargs("reset_beat=%d", reset_beat));
    void'($value$plusargs("resume_chirp=%d", resume_chirp));
    wait (rst_n);
    if (reset_chirp >= 0) begin
      if (resume_chirp < 32'(reset_chirp) || resume_chirp >= num_chirps ||
          (resume_chirp > 0 && frame_of(resume_chirp) == frame_of(resume_chirp - 1))) begin
        $fatal(1, "TEST FAILED: chirp %0d does not start a frame after chirp %0d", resume_chirp,
               reset_chirp);
      end
      do begin
        @(posedge clk);
      end while (drive_c != 32'(reset_chirp) || drive_b != reset_beat);
      $display("reset at cycle %0d: chirp %0d beat %0d taken, chirp %0d beat %0d out",
               cycle, drive_c, drive_b, check_c, check_b);
      mid_reset <= 1'b1;
      rst_n <= 1'b0;
      repeat (RESET_CYCLES - 1) @(posedge clk);
      release_next <= 1'b1;
      @(posedge clk);
      rst_n <= 1'b1;
      mid_reset <= 1'b0;
      release_next <= 1'b0;
      reset_done <= 1'b1;
    end
  end

  // SEQUENCE
  initial begin
    int unsigned run_first;
    int unsigned run_length;
    int unsigned per_chirp;
    logic rate_checked;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    wait (check_c == num_chirps);
    repeat (10) @(posedge clk);
    if (dump != 0) begin
      $fclose(dump);
    end
    $display("last beat out at cycle %0d", end_cycle[num_chirps-1]);
    if (out_valid) begin
      errors++;
      $display("output valid after the last expected beat");
    end

    // Chirp rate over the longest run of same-size chirps, and the time from a
    // chirp's first beat in to its last beat out.
    run_first = 0;
    run_length = 0;
    for (int unsigned c = 1; c < num_chirps; c++) begin
      int unsigned first;
      first = c;
      while (first > 0 && size_log2(first - 1) == size_log2(c) &&
             frame_of(first - 1) == frame_of(c)) begin
        first--;
      end
      if (c - first > run_length) begin
        run_first = first;
        run_length = c - first;
      end
    end
    for (int unsigned c = 1; c < num_chirps; c++) begin
      if (size_log2(c) != size_log2(c - 1) && accepted[c] && accepted[c-1] &&
          (reset_chirp < 0 || c != resume_chirp)) begin
        $display("size %0d to %0d: %0d cycles from the last chirp's first beat to the next one",
                 1 << size_log2(c - 1), 1 << size_log2(c), accept_cycle[c] - accept_cycle[c-1]);
      end
    end

    rate_checked = 1'b0;
    if (run_length > 0) begin
      per_chirp = (accept_cycle[run_first+run_length] - accept_cycle[run_first]) / run_length;
      $display("%0d x %0d chirps: %0d cycles per chirp over %0d chirps, %0d cycles first beat in to last beat out",
               2 * NUM_PAIRS, 1 << size_log2(run_first), per_chirp, run_length + 1,
               end_cycle[run_first] - accept_cycle[run_first]);
      if (stall_pct == 0 && !pattern && NUM_PAIRS == 8 && size_log2(run_first) == 9) begin
        rate_checked = 1'b1;
        if (per_chirp > CHIRP_CYCLES_MAX) begin
          errors++;
          $display("chirp rate %0d cycles above %0d", per_chirp, CHIRP_CYCLES_MAX);
        end
      end
    end
    if (!rate_checked) begin
      $display("chirp rate not checked: needs 16 channels, 512 points and no stalls");
    end
    if (pattern) begin
      $display("stall pattern: %0d input pauses, %0d output holds", in_pause.pauses,
               out_pause.pauses);
      $display("lane stalled %0d cycles before an even step and %0d before an odd one, longest %0d",
               stalls_even, stalls_odd, stall_run_max);
      if (stalls_even == 0 || stalls_odd == 0 || stall_run_max < PAUSE_LONG / 2) begin
        errors++;
        $display("stall pattern missed a step phase or the long stall");
      end
    end

    if (reset_chirp >= 0) begin
      int unsigned expected_after;
      expected_after = 0;
      for (int unsigned c = resume_chirp; c < num_chirps; c++) begin
        expected_after += chirp_beats(c);
      end
      if (!reset_done || checked_after_reset != expected_after || !first_offered) begin
        errors++;
        $display("reset: %0d of %0d beats checked after it, first cycle %s",
                 checked_after_reset, expected_after, first_offered ? "offered" : "not offered");
      end
      if (errors == 0) begin
        $display("TEST PASSED: %0d beats checked before the reset, %0d after it",
                 checked - checked_after_reset, checked_after_reset);
      end else begin
        $display("TEST FAILED: %0d errors", errors);
      end
    end else if (errors == 0 && checked == num_beats) begin
      $display("TEST PASSED: %0d chirps, %0d beats checked", num_chirps, checked);
    end else begin
      $display("TEST FAILED: %0d errors, %0d of %0d beats checked", errors, checked, num_beats);
    end
    $finish;
  end

endmodule
