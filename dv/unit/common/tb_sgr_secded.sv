module tb_sgr_secded;

  localparam int unsigned WATCHDOG = 50_000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic [1:0] done;

  sgr_secded_bench #(
    .DATA_W(64)
  ) u_64 (
    .clk_i (clk),
    .done_o(done[0])
  );

  sgr_secded_bench #(
    .DATA_W(128)
  ) u_128 (
    .clk_i (clk),
    .done_o(done[1])
  );

  initial begin
    void'($urandom(32'd5150));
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
