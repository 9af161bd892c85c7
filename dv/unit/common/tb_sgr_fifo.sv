module tb_sgr_fifo;

  localparam int unsigned WATCHDOG = 20_000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic [3:0] done;

  // Flop FIFOs of odd and power-of-two depth, a single entry, and a RAM FIFO
  sgr_fifo_bench #(
    .WIDTH(8),
    .DEPTH(5)
  ) u_flops_odd (
    .clk_i (clk),
    .done_o(done[0])
  );

  sgr_fifo_bench #(
    .WIDTH(33),
    .DEPTH(16)
  ) u_flops (
    .clk_i (clk),
    .done_o(done[1])
  );

  sgr_fifo_bench #(
    .WIDTH(4),
    .DEPTH(1)
  ) u_single (
    .clk_i (clk),
    .done_o(done[2])
  );

  sgr_fifo_bench #(
    .WIDTH(72),
    .DEPTH(100)
  ) u_ram (
    .clk_i (clk),
    .done_o(done[3])
  );

  initial begin
    void'($urandom(32'd7321));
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
