module tb_sgr_skid;

  localparam int unsigned WIDTH = 24;
  localparam int unsigned CYCLES = 6000;
  localparam int unsigned PHASE = 500;
  localparam int unsigned WATCHDOG = 10_000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic             rst_n;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;

  sgr_skid #(
    .WIDTH(WIDTH)
  ) u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .in_valid_i (in_valid),
    .in_ready_o (in_ready),
    .in_data_i  (in_data),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready),
    .out_data_o (out_data)
  );

  // MODEL AND MONITOR
  logic [WIDTH-1:0] model[$];
  logic accepted;
  int unsigned pops;
  int unsigned phase_pops;
  int unsigned stalls_full;

  always @(posedge clk) begin
    accepted <= 1'b0;
    if (rst_n) begin
      if (model.size() > 2) begin
        $fatal(1, "skid holds %0d entries", model.size());
      end
      if (out_valid != (model.size() != 0)) begin
        $fatal(1, "out_valid %0b with %0d entries", out_valid, model.size());
      end
      if (!in_ready) begin
        stalls_full++;
      end
      if (out_valid && out_ready) begin
        if (out_data != model[0]) begin
          $fatal(1, "popped %h, expected %h", out_data, model[0]);
        end
        void'(model.pop_front());
        pops++;
        phase_pops++;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        accepted <= 1'b1;
      end
    end
  end

  // DRIVER
  int unsigned valid_pct[4] = '{100, 90, 30, 60};
  int unsigned ready_pct[4] = '{100, 40, 90, 60};

  initial begin
    void'($urandom(32'd4242));
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle == CYCLES / 2 + 3) begin
        rst_n = 1'b0;
        in_valid = 1'b0;
        @(negedge clk);
        model.delete();
        rst_n = 1'b1;
        if (out_valid || !in_ready) begin
          $fatal(1, "not empty after reset");
        end
      end
      if (cycle % PHASE == 0) begin
        if ((cycle / PHASE) % 4 == 1 && phase_pops < PHASE - 8) begin
          $fatal(1, "%0d pops in a streaming phase of %0d cycles", phase_pops, PHASE);
        end
        phase_pops = 0;
      end
      if (!in_valid || accepted) begin
        in_valid = ($urandom_range(99) < valid_pct[(cycle/PHASE)%4]);
        in_data  = WIDTH'($urandom);
      end
      out_ready = ($urandom_range(99) < ready_pct[(cycle/PHASE)%4]);
    end

    @(negedge clk);
    in_valid  = 1'b0;
    out_ready = 1'b1;
    repeat (4) @(negedge clk);
    if (model.size() != 0 || stalls_full == 0) begin
      $fatal(1, "%0d entries left, %0d cycles with in_ready low", model.size(), stalls_full);
    end
    $display("%0d pops, %0d cycles with in_ready low", pops, stalls_full);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED watchdog after %0d cycles", WATCHDOG);
    $fatal(1);
  end

endmodule
