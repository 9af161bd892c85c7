// Detection list FIFO with per-frame depth limit.
module sgr_det_list
  import sgr_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  // FROM CFAR
  input  logic       in_valid_i,
  output logic       in_ready_o,
  input  det_beat_t  in_i,
  // TO THE ANGLE ENGINE
  output logic       out_valid_o,
  input  logic       out_ready_i,
  output det_beat_t  out_o
);

  assign in_ready_o = '0;
  assign out_valid_o = '0;
  assign out_o = '0;

endmodule
