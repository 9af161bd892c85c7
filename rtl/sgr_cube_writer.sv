// Tile buffers and burst generation for the range-major cube.
module sgr_cube_writer
  import sgr_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,
  input  frame_ctx_t [1:0]  ctx_i,
  // RANGE BINS
  input  logic              in_valid_i,
  output logic              in_ready_o,
  input  bin_beat_t         in_i,
  // ABORT OF A FRAME
  input  logic              abort_i,
  input  logic              abort_slot_i,
  input  logic [FRAME_W-1:0] abort_frame_i,
  // MEMORY PORT WRITE CLIENT
  output logic              wr_req_valid_o,
  input  logic              wr_req_ready_i,
  output wr_req_t           wr_req_o,
  output beat_t             wr_data_o,
  output strb_t             wr_strb_o,
  input  logic              wr_data_pop_i,
  input  logic              wr_done_i,
  input  logic              wr_err_i,
  // COMPLETION
  output logic              front_done_o,
  output logic              front_done_slot_o,
  output logic              abort_done_o,
  output logic              abort_done_slot_o,
  // FRAME ERRORS
  output logic              err_valid_o,
  output logic              err_slot_o,
  output err_flags_t        err_flags_o
);

  assign in_ready_o = '0;
  assign wr_req_valid_o = '0;
  assign wr_req_o = '0;
  assign wr_data_o = '0;
  assign wr_strb_o = '0;
  assign front_done_o = '0;
  assign front_done_slot_o = '0;
  assign abort_done_o = '0;
  assign abort_done_slot_o = '0;
  assign err_valid_o = '0;
  assign err_slot_o = '0;
  assign err_flags_o = '0;

endmodule
