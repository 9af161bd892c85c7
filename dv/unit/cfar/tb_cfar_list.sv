// CFAR and detection list against the reference model, with random stalls on both sides.
module tb_cfar_list;
  import sgr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  logic clk;
  logic rst_n;

  frame_ctx_t [1:0] ctx;
  logic             pow_valid;
  logic             pow_ready;
  power_beat_t      pow_beat;
  logic             mid_valid;
  logic             mid_ready;
  det_beat_t        mid_beat;
  logic             out_valid;
  logic             out_ready;
  det_beat_t        out_beat;

  sgr_cfar u_cfar (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .ctx_i      (ctx),
    .pow_valid_i(pow_valid),
    .pow_ready_o(pow_ready),
    .pow_i      (pow_beat),
    .det_valid_o(mid_valid),
    .det_ready_i(mid_ready),
    .det_o      (mid_beat)
  );

  sgr_det_list u_list (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .in_valid_i (mid_valid),
    .in_ready_o (mid_ready),
    .in_i       (mid_beat),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready),
    .out_o      (out_beat)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // EXPECTED STREAM
  typedef struct {
    int unsigned kind;
    int unsigned frame;
    int unsigned slot;
    int unsigned range;
    int unsigned doppler;
    longint unsigned power;
    longint unsigned noise;
    int unsigned dropped;
  } expect_t;

  expect_t expected[$];
  int unsigned errors = 0;
  int unsigned checked = 0;

  task automatic load_expected(string path);
    int fd;
    expect_t e;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%h %h %h %h %h %h %h %h", e.kind, e.frame, e.slot, e.range, e.doppler,
                   e.power, e.noise, e.dropped) == 8) begin
      expected.push_back(e);
    end
    $fclose(fd);
  endtask

  // OUTPUT CHECK
  int unsigned seed_out = 17;
  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      expect_t e;
      if (expected.size() == 0) begin
        $display("TEST FAILED: unexpected beat kind %0d frame %0d", out_beat.kind, out_beat.frame);
        errors++;
      end else begin
        e = expected.pop_front();
        checked++;
        if (int'(out_beat.kind) != e.kind || out_beat.frame != e.frame[FRAME_W-1:0]
            || out_beat.slot != e.slot[0]
            || (e.kind == 1 && (out_beat.det.range != e.range[RANGE_W-1:0]
                                || out_beat.det.doppler != e.doppler[LOOP_W-1:0]
                                || out_beat.det.power != e.power[31:0]
                                || out_beat.det.noise != e.noise[31:0]))
            || (e.kind == 2 && out_beat.dropped != e.dropped[15:0])) begin
          errors++;
          if (errors < 10) begin
            $display("mismatch at beat %0d: expected kind %0d r %0d d %0d p %0h n %0h drop %0d",
                     checked, e.kind, e.range, e.doppler, e.power, e.noise, e.dropped);
            $display("                      observed kind %0d r %0d d %0d p %0h n %0h drop %0d",
                     out_beat.kind, out_beat.det.range, out_beat.det.doppler, out_beat.det.power,
                     out_beat.det.noise, out_beat.dropped);
          end
        end
      end
    end
  end

  initial process::self().srandom(seed_out);
  always @(posedge clk) out_ready <= ($urandom % 100) < 70;

  // INPUT DRIVER
  logic fired_q;
  always @(posedge clk) fired_q <= pow_valid && pow_ready;

  task automatic drive_frames(string path);
    int fd;
    int unsigned slot, number, n_log2, l_log2, enable, guard, train, alpha;
    int unsigned rows, loops;
    longint unsigned value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%h %h %h %h %h %h %h %h", slot, number, n_log2, l_log2, enable, guard,
                   train, alpha) == 8) begin
      rows  = 1 << n_log2;
      loops = 1 << l_log2;
      // The slot's context may change once the previous frame of that slot has left CFAR.
      wait (!u_cfar.frame_active_q || u_cfar.frame_slot_q != slot[0]);
      ctx[slot].prof.n_log2          = n_log2[NLOG2_W-1:0];
      ctx[slot].prof.l_log2          = l_log2[NLOG2_W-1:0];
      ctx[slot].prof.cfar_doppler_en = enable[0];
      ctx[slot].prof.cfar_gd         = guard[2:0];
      ctx[slot].prof.cfar_td         = train[4:0];
      ctx[slot].prof.cfar_gr         = 3'd1;
      ctx[slot].prof.cfar_tr         = 5'd2;
      ctx[slot].prof.cfar_alpha_d    = alpha[15:0];
      ctx[slot].frame                = number[FRAME_W-1:0];
      for (int r = 0; r < rows; r++) begin
        for (int d = 0; d < loops; d++) begin
          void'($fscanf(fd, "%h", value));
          // Drive on the falling edge and learn from fired_q whether the rising edge took it
          while (($urandom % 100) < 30) begin
            pow_valid = 1'b0;
            @(negedge clk);
          end
          pow_beat.frame    = number[FRAME_W-1:0];
          pow_beat.slot     = slot[0];
          pow_beat.range    = RANGE_W'(r);
          pow_beat.doppler  = LOOP_W'(d);
          pow_beat.last_bin = (d == loops - 1);
          pow_beat.last_row = (r == rows - 1);
          pow_beat.power    = value[31:0];
          pow_valid         = 1'b1;
          do @(negedge clk); while (!fired_q);
        end
      end
      pow_valid = 1'b0;
    end
    $fclose(fd);
  endtask

  int unsigned mid_count = 0;
  always @(posedge clk) if (mid_valid && mid_ready) mid_count++;
  int unsigned cycles = 0;
  always @(posedge clk) begin
    cycles++;
    if (cycles % 200_000 == 0) begin
      $display("cycle %0d: %0d beats checked, %0d expected left, cfar state %0d rows %0d decided %0d mid %0d out_valid %0d",
               cycles, checked, expected.size(), u_cfar.state_q, u_cfar.rows_in_q, u_cfar.decide_row_q, mid_count, out_valid);
    end
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog, %0d beats still expected", expected.size());
      $fatal(1, "watchdog");
    end
  end

  string dir;
  initial begin
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    ctx       = '0;
    pow_valid = 1'b0;
    pow_beat  = '0;
    rst_n     = 1'b0;
    load_expected({dir, "/expected.txt"});
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    drive_frames({dir, "/frames.txt"});
    wait (expected.size() == 0);
    repeat (20) @(posedge clk);
    if (errors == 0 && !out_valid) begin
      $display("checked %0d list beats", checked);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
