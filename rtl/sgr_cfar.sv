// Two-dimensional CFAR over streamed power rows.
module sgr_cfar
  import sgr_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,
  input  frame_ctx_t [1:0]  ctx_i,
  // POWER CELLS
  input  logic              pow_valid_i,
  output logic              pow_ready_o,
  input  power_beat_t       pow_i,
  // DETECTIONS AND FRAME TOKENS
  output logic              det_valid_o,
  input  logic              det_ready_i,
  output det_beat_t         det_o
);

  assign pow_ready_o = '0;
  assign det_valid_o = '0;
  assign det_o = '0;

endmodule
