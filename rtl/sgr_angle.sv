// Angle engine: snapshot gather, calibration, grid mapping, 2D FFT and peaks.
module sgr_angle
  import sgr_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  frame_ctx_t [1:0]         ctx_i,
  input  logic [1:0][RANGE_W:0]    wm_i,
  // DETECTIONS
  input  logic                     det_valid_i,
  output logic                     det_ready_o,
  input  det_beat_t                det_i,
  // MEMORY PORT READ CLIENT
  output logic                     rd_req_valid_o,
  input  logic                     rd_req_ready_i,
  output rd_req_t                  rd_req_o,
  input  logic                     rd_resp_valid_i,
  input  rd_resp_t                 rd_resp_i,
  // CALIBRATION AND CHANNEL MAP TABLES
  output logic                     cal_rd_en_o,
  output logic                     cal_bank_o,
  output logic [VCH_W-1:0]         cal_addr_o,
  input  cplx_t                    cal_data_i,
  output logic                     map_rd_en_o,
  output logic                     map_bank_o,
  output logic [VCH_W-1:0]         map_addr_o,
  input  logic [15:0]              map_data_i,
  // RECORDS
  output logic                     rec_valid_o,
  input  logic                     rec_ready_i,
  output rec_beat_t                rec_o,
  // LAST SNAPSHOT OF A FRAME RETURNED
  output logic                     snap_done_o,
  output logic                     snap_done_slot_o,
  // FRAME ERRORS
  output logic                     err_valid_o,
  output logic                     err_slot_o,
  output err_flags_t               err_flags_o
);

  assign det_ready_o = '0;
  assign rd_req_valid_o = '0;
  assign rd_req_o = '0;
  assign cal_rd_en_o = '0;
  assign cal_bank_o = '0;
  assign cal_addr_o = '0;
  assign map_rd_en_o = '0;
  assign map_bank_o = '0;
  assign map_addr_o = '0;
  assign rec_valid_o = '0;
  assign rec_o = '0;
  assign snap_done_o = '0;
  assign snap_done_slot_o = '0;
  assign err_valid_o = '0;
  assign err_slot_o = '0;
  assign err_flags_o = '0;

endmodule
