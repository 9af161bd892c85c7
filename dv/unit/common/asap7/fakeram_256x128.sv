// Simulation model of the ASAP7 fakeram_256x128 macro, one port without write mask.
module fakeram_256x128 (
  input  logic         clk,
  input  logic         ce_in,
  input  logic         we_in,
  input  logic [  7:0] addr_in,
  input  logic [127:0] wd_in,
  output logic [127:0] rd_out
);

  logic [127:0] mem[256];

  // The output is taken as undefined after a write or an idle cycle, so the
  // wrapper has to hold read data itself.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : 'x;
  end

endmodule
