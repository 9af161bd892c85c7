module tb_fft_lane #(
  parameter int unsigned MAX_LOG2 = 10,
  parameter bit          ONE_PORT = 1'b0
);
  import sgr_pkg::*;

  localparam int unsigned MAX_TRANSFORMS = 256;
  localparam int unsigned MAX_SAMPLES = 1 << 17;
  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;
  localparam int unsigned NUM_PASSES = 3;  // full rate, with stalls, with a reset inside

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // DUT
  logic [NLOG2_W-1:0] nlog2;
  logic [MAX_LOG2-1:0] scale;
  logic in_valid;
  logic in_ready;
  cplx_t in_data;
  logic in_last;
  logic out_valid;
  logic out_ready;
  cplx_t out_data;
  logic [MAX_LOG2-1:0] out_index;
  logic out_last;
  logic ovf;

  sgr_fft_lane #(
    .MAX_LOG2(MAX_LOG2),
    .ONE_PORT(ONE_PORT)
  ) dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .nlog2_i    (nlog2),
    .scale_i    (scale),
    .in_valid_i (in_valid),
    .in_ready_o (in_ready),
    .in_data_i  (in_data),
    .in_last_i  (in_last),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready),
    .out_data_o (out_data),
    .out_index_o(out_index),
    .out_last_o (out_last),
    .ovf_o      (ovf)
  );

  // VECTORS
  logic [31:0] meta[2];
  logic [31:0] config_words[MAX_TRANSFORMS];
  logic [31:0] in_words[MAX_SAMPLES];
  logic [31:0] out_words[MAX_SAMPLES];
  int unsigned num_transforms;
  int unsigned num_samples;
  int unsigned first_sample[MAX_TRANSFORMS];

  function automatic int unsigned size_log2(int unsigned t);
    return config_words[t][3:0];
  endfunction

  function automatic int unsigned reverse(int unsigned value, int unsigned bits);
    int unsigned result;
    result = 0;
    for (int unsigned b = 0; b < bits; b++) begin
      result |= ((value >> b) & 1) << (bits - 1 - b);
    end
    return result;
  endfunction

  initial begin
    string dir;
    if (!$value$plusargs("vectors=%s", dir)) begin
      dir = ".";
    end
    $readmemh({dir, "/lane_meta.hex"}, meta);
    num_transforms = meta[0];
    num_samples = meta[1];
    if (num_transforms == 0 || num_transforms > MAX_TRANSFORMS || num_samples > MAX_SAMPLES) begin
      $fatal(1, "TEST FAILED: bad vector files in %s", dir);
    end
    $readmemh({dir, "/lane_cfg.hex"}, config_words, 0, num_transforms - 1);
    $readmemh({dir, "/lane_in.hex"}, in_words, 0, num_samples - 1);
    $readmemh({dir, "/lane_out.hex"}, out_words, 0, num_samples - 1);
    first_sample[0] = 0;
    for (int unsigned t = 1; t < num_transforms; t++) begin
      first_sample[t] = first_sample[t-1] + (1 << size_log2(t - 1));
    end
  end

  // CLOCK COUNT AND WATCHDOG
  int unsigned cycle = 0;
  int unsigned stall_pct = 0;
  int unsigned drive_pass = 0;
  int unsigned check_pass = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "TEST FAILED: watchdog at cycle %0d, pass %0d", cycle, check_pass);
    end
  end

  // DRIVER
  // valid stays high until the sample is taken, and settings are held for the
  // whole transform.
  int unsigned drive_t = 0;
  int unsigned drive_k = 0;
  logic drive_done = 1'b0;

  task automatic present(int unsigned t, int unsigned k);
    int unsigned s;
    s = first_sample[t] + k;
    nlog2 <= NLOG2_W'(size_log2(t));
    scale <= MAX_LOG2'(config_words[t] >> 4);
    in_data <= in_words[s];
    in_last <= (k == (1 << size_log2(t)) - 1);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_last <= 1'b0;
      nlog2 <= '0;
      scale <= '0;
      in_data <= '0;
      drive_t <= 0;
      drive_k <= 0;
      if (in_ready && cycle > 0) begin
        errors++;
        $display("in_ready high in reset at cycle %0d", cycle);
      end
    end else if (!drive_done && drive_pass == check_pass) begin
      int unsigned t;
      int unsigned k;
      t = drive_t;
      k = drive_k;
      if (in_valid && in_ready) begin
        k++;
        if (k == (1 << size_log2(t))) begin
          k = 0;
          t++;
        end
      end
      if (t == num_transforms) begin
        in_valid <= 1'b0;
        drive_done <= 1'b1;
      end else if (in_valid && !in_ready) begin
        in_valid <= 1'b1;
      end else begin
        in_valid <= ($urandom_range(99) >= stall_pct);
        present(t, k);
      end
      if (t == num_transforms) begin
        drive_t <= 0;
        drive_k <= 0;
      end else begin
        drive_t <= t;
        drive_k <= k;
      end
    end
  end

  // CHECKER
  int unsigned check_t = 0;
  int unsigned check_k = 0;
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned in_first_cycle[MAX_TRANSFORMS];
  int unsigned in_last_cycle[MAX_TRANSFORMS];
  logic seen_size[MAX_LOG2+1];

  always @(posedge clk) begin
    if (rst_n && in_valid && in_ready) begin
      if (in_last) begin
        in_last_cycle[drive_t] <= cycle;
      end
      if (drive_k == 0) begin
        in_first_cycle[drive_t] <= cycle;
      end
    end
  end

  // The first cycle is skipped by the reset checks, as registers are only
  // reset at the first clock edge.
  always @(posedge clk) begin
    if (!rst_n) begin
      out_ready <= 1'b0;
    end else begin
      out_ready <= ($urandom_range(99) >= stall_pct);
    end
  end

  // Samples refused at full rate other than for a change of size
  int unsigned refused = 0;

  always @(posedge clk) begin
    if (rst_n && check_pass == 0 && in_valid && !in_ready &&
        !(drive_k == 0 && drive_t > 0 && size_log2(drive_t) != size_log2(drive_t - 1))) begin
      refused++;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      check_t <= 0;
      check_k <= 0;
      if (out_valid && cycle > 0) begin
        errors++;
        $display("output valid in reset at cycle %0d", cycle);
      end
    end else if (out_valid && out_ready) begin
      int unsigned t;
      int unsigned k;
      int unsigned n_log2;
      logic [31:0] expected;
      logic last;
      t = check_t;
      k = check_k;
      n_log2 = size_log2(t);
      expected = out_words[first_sample[t]+k];
      last = (k == (1 << n_log2) - 1);
      if (out_data !== expected || out_index !== MAX_LOG2'(reverse(k, n_log2)) ||
          out_last !== last) begin
        errors++;
        if (errors <= 10) begin
          $display("mismatch pass %0d transform %0d (N %0d) position %0d: data %08x index %0d last %0b, expected %08x index %0d last %0b",
                   check_pass, t, 1 << n_log2, k, out_data, out_index, out_last, expected,
                   reverse(k, n_log2), last);
        end
      end
      if (last && ovf !== config_words[t][20]) begin
        errors++;
        $display("overflow flag pass %0d transform %0d: %0b, expected %0b", check_pass, t, ovf,
                 config_words[t][20]);
      end
      if (k == 0 && check_pass == 0 && !seen_size[n_log2]) begin
        $display("N %4d: first sample in to first out %0d cycles", 1 << n_log2,
                 cycle - in_first_cycle[t]);
      end
      if (last && check_pass == 0 && !seen_size[n_log2]) begin
        seen_size[n_log2] = 1'b1;
        $display("N %4d: last sample in to last out %0d cycles", 1 << n_log2,
                 cycle - in_last_cycle[t]);
      end
      checked++;
      k++;
      if (k == (1 << n_log2)) begin
        k = 0;
        t++;
      end
      if (t == num_transforms) begin
        t = 0;
        check_pass <= check_pass + 1;
      end
      check_t <= t;
      check_k <= k;
    end
  end

  // SEQUENCE
  initial begin
    int unsigned start;
    foreach (seen_size[n]) seen_size[n] = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    start = cycle;
    wait (check_pass == 1);
    $display("pass 0, full rate: %0d samples in %0d cycles, %0d refused outside a size change",
             num_samples, cycle - start, refused);
    if (refused != 0) begin
      errors++;
    end

    @(posedge clk);
    stall_pct <= 30;
    drive_done <= 1'b0;
    drive_pass <= 1;
    wait (check_pass == 2);

    // Reset in mid-traffic, then the whole list again
    @(posedge clk);
    drive_done <= 1'b0;
    drive_pass <= 2;
    repeat (num_samples / 3) @(posedge clk);
    $display("reset at cycle %0d, transform %0d in, %0d out", cycle, drive_t, check_t);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    drive_done <= 1'b0;
    rst_n <= 1'b1;
    wait (check_pass == NUM_PASSES);
    repeat (10) @(posedge clk);

    if (out_valid) begin
      errors++;
      $display("output valid after the last expected sample");
    end
    if (errors == 0) begin
      $display("TEST PASSED: %0d passes of %0d transforms, %0d samples checked", NUM_PASSES,
               num_transforms, checked);
    end else begin
      $display("TEST FAILED: %0d errors, %0d samples checked", errors, checked);
    end
    $finish;
  end

endmodule
