module tb_sgr_cmul;

  localparam int unsigned WATCHDOG = 100_000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic [2:0] done;

  sgr_cmul_bench #(
    .SHIFT(14)
  ) u_shift14 (
    .clk_i (clk),
    .done_o(done[0])
  );

  sgr_cmul_bench #(
    .SHIFT(15)
  ) u_shift15 (
    .clk_i (clk),
    .done_o(done[1])
  );

  sgr_cmul_bench #(
    .SHIFT(1)
  ) u_shift1 (
    .clk_i (clk),
    .done_o(done[2])
  );

  initial begin
    void'($urandom(32'd9001));
    wait (&done);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED watchdog after %0d cycles", WATCHDOG);
    $fatal(1);
  end

endmodule
