// Doppler engine with three rotating plane buffers and channel-summed power.
module sgr_doppler
  import sgr_pkg::*;
(
  input  logic               clk_i,
  input  logic               rst_ni,
  input  frame_ctx_t [1:0]   ctx_i,
  // FRAME FROM THE SEQUENCER
  input  logic               frame_valid_i,
  output logic               frame_ready_o,
  input  logic               frame_slot_i,
  // MEMORY PORT READ CLIENT
  output logic               rd_req_valid_o,
  input  logic               rd_req_ready_i,
  output rd_req_t            rd_req_o,
  input  logic               rd_resp_valid_i,
  input  rd_resp_t           rd_resp_i,
  // MEMORY PORT WRITE CLIENT
  output logic               wr_req_valid_o,
  input  logic               wr_req_ready_i,
  output wr_req_t            wr_req_o,
  output beat_t              wr_data_o,
  output strb_t              wr_strb_o,
  input  logic               wr_data_pop_i,
  input  logic               wr_done_i,
  input  logic               wr_err_i,
  // DOPPLER WINDOW TABLE
  output logic               dwin_rd_en_o,
  output logic               dwin_bank_o,
  output logic [LOOP_W-1:0]  dwin_addr_o,
  input  logic [15:0]        dwin_data_i,
  // POWER CELLS TO CFAR
  output logic               pow_valid_o,
  input  logic               pow_ready_i,
  output power_beat_t        pow_o,
  // WATERMARK
  output logic               wm_valid_o,
  output logic               wm_slot_o,
  output logic [RANGE_W:0]   wm_count_o,
  // FRAME ERRORS
  output logic               err_valid_o,
  output logic               err_slot_o,
  output err_flags_t         err_flags_o
);

  assign frame_ready_o = '0;
  assign rd_req_valid_o = '0;
  assign rd_req_o = '0;
  assign wr_req_valid_o = '0;
  assign wr_req_o = '0;
  assign wr_data_o = '0;
  assign wr_strb_o = '0;
  assign dwin_rd_en_o = '0;
  assign dwin_bank_o = '0;
  assign dwin_addr_o = '0;
  assign pow_valid_o = '0;
  assign pow_o = '0;
  assign wm_valid_o = '0;
  assign wm_slot_o = '0;
  assign wm_count_o = '0;
  assign err_valid_o = '0;
  assign err_slot_o = '0;
  assign err_flags_o = '0;

endmodule
