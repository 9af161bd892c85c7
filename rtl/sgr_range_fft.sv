// Two-lane range FFT, 128 to RANGE_MAX points.
module sgr_range_fft
  import sgr_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,
  input  frame_ctx_t [1:0]  ctx_i,
  // INPUT
  input  logic              in_valid_i,
  output logic              in_ready_o,
  input  lane_beat_t        in_i,
  // OUTPUT, BIT-REVERSED ORDER
  output logic              out_valid_o,
  input  logic              out_ready_i,
  output bin_beat_t         out_o
);

  assign in_ready_o = '0;
  assign out_valid_o = '0;
  assign out_o = '0;

endmodule
