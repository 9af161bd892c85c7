// Simulation model of the ASAP7 fakeram7_2048x39 macro, one port without write mask.
module fakeram7_2048x39 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [10:0] addr_in,
  input  logic [38:0] wd_in,
  output logic [38:0] rd_out
);

  logic [38:0] mem[2048];

  // The output is taken as undefined after a write or an idle cycle, so the
  // wrapper has to hold read data itself.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : 'x;
  end

endmodule
