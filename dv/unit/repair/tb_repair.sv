module tb_repair;
  import sgr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;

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
  pair_beat_t               in_beat;
  logic                     out_valid;
  logic                     out_ready;
  lane_beat_t               out_beat;
  logic                     rwin_rd_en;
  logic                     rwin_bank;
  logic       [RANGE_W-1:0] rwin_addr;
  logic       [       15:0] rwin_data;

  sgr_repair u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .ctx_i       (ctx),
    .in_valid_i  (in_valid),
    .in_ready_o  (in_ready),
    .in_i        (in_beat),
    .out_valid_o (out_valid),
    .out_ready_i (out_ready),
    .out_o       (out_beat),
    .rwin_rd_en_o(rwin_rd_en),
    .rwin_bank_o (rwin_bank),
    .rwin_addr_o (rwin_addr),
    .rwin_data_i (rwin_data)
  );

  int errors = 0;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "TEST FAILED too many errors");
  endtask

  // WINDOW TABLE
  // One-cycle registered read. The data is scrambled in cycles without a
  // read, so the unit must keep the word it read itself.
  logic [15:0] window[2][RANGE_MAX];

  always @(posedge clk) begin
    if (rwin_rd_en) begin
      rwin_data <= window[rwin_bank][rwin_addr];
    end else begin
      rwin_data <= 16'($urandom);
    end
  end

  // REFERENCE ARITHMETIC
  function automatic longint round_conv(longint x, int s);
    if (s == 0) return x;
    return (x + (longint'(1) << (s - 1)) - 1 + ((x >>> s) & 1)) >>> s;
  endfunction

  function automatic longint sat16(longint x, ref bit clip);
    if (x > 32767) begin
      clip = 1'b1;
      return 32767;
    end
    if (x < -32768) begin
      clip = 1'b1;
      return -32768;
    end
    return x;
  endfunction

  // STIMULUS AND EXPECTED BEATS
  pair_beat_t in_queue            [$];
  lane_beat_t want_queue          [$];
  int         in_gap_percent = 10;
  int         ready_percent = 70;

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

  always @(posedge clk) begin
    out_ready <= ($urandom_range(99) < ready_percent);
  end

  // One chirp of every pair, with a DC offset per channel and the odd
  // extreme sample so that both clip points are reached
  task automatic queue_chirp(int frame, int slot, int chirp, int n_log2, int dc_offset,
                             bit flag_in);
    int n;
    logic signed [15:0] xi[NUM_RX][];
    logic signed [15:0] xq[NUM_RX][];
    longint sum_i[NUM_RX];
    longint sum_q[NUM_RX];
    bit clip_any;
    n = 1 << n_log2;
    clip_any = flag_in;
    for (int x = 0; x < NUM_RX; x++) begin
      xi[x] = new[n];
      xq[x] = new[n];
      sum_i[x] = 0;
      sum_q[x] = 0;
      for (int k = 0; k < n; k++) begin
        int vi;
        int vq;
        vi = $urandom_range(8000) - 4000 + dc_offset;
        vq = $urandom_range(8000) - 4000 - dc_offset;
        if ($urandom_range(999) == 0) vi = 32767;
        if ($urandom_range(999) == 1) vq = -32768;
        if (vi > 32767) vi = 32767;
        if (vi < -32768) vi = -32768;
        if (vq > 32767) vq = 32767;
        if (vq < -32768) vq = -32768;
        xi[x][k] = 16'(vi);
        xq[x][k] = 16'(vq);
        sum_i[x] += vi;
        sum_q[x] += vq;
      end
    end
    for (int j = 0; j < NUM_PAIRS; j++) begin
      for (int k = 0; k < n; k++) begin
        pair_beat_t b;
        lane_beat_t w;
        b = '0;
        b.desc.frame = FRAME_W'(frame);
        b.desc.slot = 1'(slot);
        b.desc.chirp = CHIRP_W'(chirp);
        b.desc.loop = LOOP_W'(chirp / NUM_TX);
        b.desc.tx = TX_W'(chirp % NUM_TX);
        b.desc.n_log2 = NLOG2_W'(n_log2);
        b.desc.err.chirp_short = flag_in;
        b.desc.err.range_overflow = flag_in && j == 0 && k == 0;
        b.pair = PAIR_W'(j);
        b.index = RANGE_W'(k);
        b.last = j == NUM_PAIRS - 1 && k == n - 1;
        w = '0;
        w.desc = b.desc;
        w.pair = b.pair;
        w.index = b.index;
        w.last = b.last;
        for (int e = 0; e < 2; e++) begin
          int x;
          longint dci;
          longint dcq;
          longint yi;
          longint yq;
          bit clip;
          x = 2 * j + e;
          b.sample[e].i = xi[x][k];
          b.sample[e].q = xq[x][k];
          b.sum_i[e] = SUM_W'(sum_i[x]);
          b.sum_q[e] = SUM_W'(sum_q[x]);
          clip = 1'b0;
          dci = round_conv(sum_i[x], n_log2);
          dcq = round_conv(sum_q[x], n_log2);
          yi = sat16(longint'(xi[x][k]) - dci, clip);
          yq = sat16(longint'(xq[x][k]) - dcq, clip);
          w.sample[e].i =
              16'(sat16(round_conv(yi * longint'(window[ctx[slot].prof.rwin_bank][k]), 15), clip));
          w.sample[e].q =
              16'(sat16(round_conv(yq * longint'(window[ctx[slot].prof.rwin_bank][k]), 15), clip));
          if (clip) clip_any = 1'b1;
        end
        // Only the last beat of the chirp has to carry every clip
        w.desc.err.range_overflow = clip_any;
        in_queue.push_back(b);
        want_queue.push_back(w);
      end
    end
  endtask

  // CHECKER
  int beats_checked = 0;
  int clipped_chirps = 0;

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      lane_beat_t w;
      if (want_queue.size() == 0) begin
        fail("unexpected output beat");
      end else begin
        w = want_queue.pop_front();
        if (out_beat.sample != w.sample) begin
          fail($sformatf(
               "chirp %0d pair %0d index %0d: %h expected %h",
               w.desc.chirp,
               w.pair,
               w.index,
               out_beat.sample,
               w.sample
               ));
        end
        if (out_beat.pair != w.pair || out_beat.index != w.index || out_beat.last != w.last) begin
          fail("beat position");
        end
        if (out_beat.desc.frame != w.desc.frame || out_beat.desc.chirp != w.desc.chirp ||
            out_beat.desc.slot != w.desc.slot || out_beat.desc.n_log2 != w.desc.n_log2 ||
            out_beat.desc.err.chirp_short != w.desc.err.chirp_short) begin
          fail("descriptor not passed through");
        end
        if (w.last && out_beat.desc.err.range_overflow != w.desc.err.range_overflow) begin
          fail($sformatf(
               "chirp %0d range_overflow %0b expected %0b",
               w.desc.chirp,
               out_beat.desc.err.range_overflow,
               w.desc.err.range_overflow
               ));
        end
        if (w.last && w.desc.err.range_overflow) clipped_chirps++;
        beats_checked++;
      end
    end
  end

  task automatic drain();
    while (want_queue.size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
  endtask

  // MAIN
  initial begin
    longint start;
    int beats;
    process::self().srandom(32'd11);
    in_beat = '0;
    ctx = '0;
    ctx[0].prof.rwin_bank = 1'b0;
    ctx[1].prof.rwin_bank = 1'b1;
    for (int i = 0; i < RANGE_MAX; i++) begin
      window[0][i] = 16'($urandom_range(32768));
      window[1][i] = (i % 97 == 0) ? 16'hffff : 16'($urandom_range(40000));
    end
    window[0][0] = 16'h8000;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Random flow on both slots and two sizes
    queue_chirp(3, 0, 0, 7, 0, 1'b0);
    queue_chirp(3, 0, 1, 7, 20000, 1'b0);
    queue_chirp(4, 1, 0, 8, -30000, 1'b1);
    queue_chirp(4, 1, 1, 8, 100, 1'b0);
    drain();

    // Sustained rate with no stalls: one pair beat per cycle
    in_gap_percent = 0;
    ready_percent  = 100;
    repeat (4) @(posedge clk);
    queue_chirp(5, 0, 2, 7, 0, 1'b0);
    beats = want_queue.size();
    start = cycle;
    drain();
    $display("%0d beats in %0d cycles", beats, cycle - start - 10);
    if (cycle - start - 10 > beats + 16) fail("below one pair beat per cycle");

    $display("%0d beats checked, %0d chirps with clips", beats_checked, clipped_chirps);
    if (clipped_chirps == 0) fail("no clip reached");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
