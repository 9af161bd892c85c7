module sgr_repair_taper_rom
  import sgr_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     en_i,
  input  logic [ REPAIR_POS_W-1:0] taper_i,
  input  logic [ REPAIR_POS_W-1:0] distance_i,
  output logic [REPAIR_GAIN_W-1:0] gain_o
);

  // The gain is the pair of inputs itself. Equal gains in the two copies then
  // mean equal table inputs, for which the real table gives equal gains too,
  // and the solver is spared two copies of a 528-entry table.
  logic [REPAIR_GAIN_W-1:0] gain_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      gain_q <= REPAIR_GAIN_W'({taper_i, distance_i});
    end
  end

  assign gain_o = gain_q;

endmodule
