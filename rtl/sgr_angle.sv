// Angle engine: snapshot gather, calibration, grid mapping, 2D FFT and peaks.
`include "sgr_assert.svh"

module sgr_angle
  import sgr_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  frame_ctx_t [      1:0]            ctx_i,
  input  logic       [      1:0][RANGE_W:0] wm_i,
  // DETECTIONS
  input  logic                              det_valid_i,
  output logic                              det_ready_o,
  input  det_beat_t                         det_i,
  // MEMORY PORT READ CLIENT
  output logic                              rd_req_valid_o,
  input  logic                              rd_req_ready_i,
  output rd_req_t                           rd_req_o,
  input  logic                              rd_resp_valid_i,
  input  rd_resp_t                          rd_resp_i,
  // CALIBRATION AND CHANNEL MAP TABLES
  output logic                              cal_rd_en_o,
  output logic                              cal_bank_o,
  output logic       [VCH_W-1:0]            cal_addr_o,
  input  cplx_t                             cal_data_i,
  output logic                              map_rd_en_o,
  output logic                              map_bank_o,
  output logic       [VCH_W-1:0]            map_addr_o,
  input  logic       [     15:0]            map_data_i,
  // RECORDS
  output logic                              rec_valid_o,
  input  logic                              rec_ready_i,
  output rec_beat_t                         rec_o,
  // LAST SNAPSHOT OF A FRAME RETURNED
  output logic                              snap_done_o,
  output logic                              snap_done_slot_o,
  // FRAME ERRORS
  output logic                              err_valid_o,
  output logic                              err_slot_o,
  output err_flags_t                        err_flags_o
);

  localparam int unsigned HALF_BEATS = SNAP_SAMPLES * 4 / (AXI_DATA_W / 8);
  localparam int unsigned SNAP_ADDR_W = $clog2(HALF_BEATS) + 1;
  localparam int unsigned GRID_ADDR_W = 9;
  localparam int unsigned TR_ADDR_W = 9;

  // TOKEN SPLIT
  // Every token goes both to the gather and to the record queue, in the same cycle.
  logic gather_ready;
  logic queue_ready;

  assign det_ready_o = gather_ready && queue_ready;

  // SNAPSHOT GATHER
  logic [1:0] snap_full;
  logic [1:0] snap_slot;
  logic [1:0][DDM_BAND_W-1:0] snap_shift;
  logic snap_release;
  logic snap_rd_en;
  logic [SNAP_ADDR_W-1:0] snap_rd_addr;
  beat_t snap_rd_data;
  logic axi_err;
  logic axi_err_slot;
  logic format_err;
  logic format_err_slot;
  logic dec_valid;
  logic dec_ready;
  logic [LOOP_W-1:0] dec_doppler;
  logic dec_ambig;

  sgr_angle_gather u_gather (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ctx_i            (ctx_i),
    .wm_i             (wm_i),
    .tok_valid_i      (det_valid_i && queue_ready),
    .tok_ready_o      (gather_ready),
    .tok_i            (det_i),
    .rd_req_valid_o   (rd_req_valid_o),
    .rd_req_ready_i   (rd_req_ready_i),
    .rd_req_o         (rd_req_o),
    .rd_resp_valid_i  (rd_resp_valid_i),
    .rd_resp_i        (rd_resp_i),
    .snap_full_o      (snap_full),
    .snap_slot_o      (snap_slot),
    .snap_shift_o     (snap_shift),
    .snap_release_i   (snap_release),
    .snap_rd_en_i     (snap_rd_en),
    .snap_rd_addr_i   (snap_rd_addr),
    .snap_rd_data_o   (snap_rd_data),
    .dec_valid_o      (dec_valid),
    .dec_ready_i      (dec_ready),
    .dec_doppler_o    (dec_doppler),
    .dec_ambig_o      (dec_ambig),
    .snap_done_o      (snap_done_o),
    .snap_done_slot_o (snap_done_slot_o),
    .axi_err_o        (axi_err),
    .axi_err_slot_o   (axi_err_slot),
    .format_err_o     (format_err),
    .format_err_slot_o(format_err_slot)
  );

  // CALIBRATION AND GRID
  logic [1:0] grid_full;
  logic [1:0] grid_slot;
  logic [1:0] grid_ovf;
  logic grid_release;
  logic grid_rd_en;
  logic grid_rd_buf;
  logic [GRID_ADDR_W-1:0] grid_rd_addr;
  cplx_t [1:0] grid_rd_data;

  sgr_angle_scatter u_scatter (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ctx_i         (ctx_i),
    .snap_full_i   (snap_full),
    .snap_slot_i   (snap_slot),
    .snap_shift_i  (snap_shift),
    .snap_release_o(snap_release),
    .snap_rd_en_o  (snap_rd_en),
    .snap_rd_addr_o(snap_rd_addr),
    .snap_rd_data_i(snap_rd_data),
    .cal_rd_en_o   (cal_rd_en_o),
    .cal_bank_o    (cal_bank_o),
    .cal_addr_o    (cal_addr_o),
    .cal_data_i    (cal_data_i),
    .map_rd_en_o   (map_rd_en_o),
    .map_bank_o    (map_bank_o),
    .map_addr_o    (map_addr_o),
    .map_data_i    (map_data_i),
    .grid_full_o   (grid_full),
    .grid_slot_o   (grid_slot),
    .grid_ovf_o    (grid_ovf),
    .grid_release_i(grid_release),
    .grid_rd_en_i  (grid_rd_en),
    .grid_rd_buf_i (grid_rd_buf),
    .grid_rd_addr_i(grid_rd_addr),
    .grid_rd_data_o(grid_rd_data)
  );

  // AZIMUTH TRANSFORM
  logic [1:0] tr_full;
  logic [1:0] tr_slot;
  logic [1:0] tr_ovf;
  logic tr_release;
  logic tr_rd_en;
  logic tr_rd_buf;
  logic [TR_ADDR_W-1:0] tr_rd_addr;
  cplx_t [1:0] tr_rd_data;

  sgr_angle_azimuth u_azimuth (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ctx_i         (ctx_i),
    .grid_full_i   (grid_full),
    .grid_slot_i   (grid_slot),
    .grid_ovf_i    (grid_ovf),
    .grid_release_o(grid_release),
    .grid_rd_en_o  (grid_rd_en),
    .grid_rd_buf_o (grid_rd_buf),
    .grid_rd_addr_o(grid_rd_addr),
    .grid_rd_data_i(grid_rd_data),
    .tr_full_o     (tr_full),
    .tr_slot_o     (tr_slot),
    .tr_ovf_o      (tr_ovf),
    .tr_release_i  (tr_release),
    .tr_rd_en_i    (tr_rd_en),
    .tr_rd_buf_i   (tr_rd_buf),
    .tr_rd_addr_i  (tr_rd_addr),
    .tr_rd_data_o  (tr_rd_data)
  );

  // ELEVATION TRANSFORM AND POWER
  logic credit;
  logic take;
  logic pw_valid;
  logic [3:0] pw_row;
  logic [1:0][POWER_W-1:0] pw_power;
  logic pw_pair_last;
  logic pw_det_last;
  logic pw_slot;
  logic pw_ovf;

  sgr_angle_elevation u_elevation (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ctx_i         (ctx_i),
    .tr_full_i     (tr_full),
    .tr_slot_i     (tr_slot),
    .tr_ovf_i      (tr_ovf),
    .tr_release_o  (tr_release),
    .tr_rd_en_o    (tr_rd_en),
    .tr_rd_buf_o   (tr_rd_buf),
    .tr_rd_addr_o  (tr_rd_addr),
    .tr_rd_data_i  (tr_rd_data),
    .credit_i      (credit),
    .take_o        (take),
    .pw_valid_o    (pw_valid),
    .pw_row_o      (pw_row),
    .pw_power_o    (pw_power),
    .pw_pair_last_o(pw_pair_last),
    .pw_det_last_o (pw_det_last),
    .pw_slot_o     (pw_slot),
    .pw_ovf_o      (pw_ovf)
  );

  // PEAKS AND INTERPOLATION
  logic res_valid;
  logic res_second;
  logic res_ovf;
  logic [1:0][ANGLE_W-1:0] res_azimuth;
  logic [1:0][ANGLE_W-1:0] res_elevation;

  sgr_angle_peak u_peak (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ctx_i          (ctx_i),
    .pw_valid_i     (pw_valid),
    .pw_row_i       (pw_row),
    .pw_power_i     (pw_power),
    .pw_pair_last_i (pw_pair_last),
    .pw_det_last_i  (pw_det_last),
    .pw_slot_i      (pw_slot),
    .pw_ovf_i       (pw_ovf),
    .res_valid_o    (res_valid),
    .res_second_o   (res_second),
    .res_ovf_o      (res_ovf),
    .res_azimuth_o  (res_azimuth),
    .res_elevation_o(res_elevation)
  );

  // RECORDS
  sgr_angle_record u_record (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .tok_valid_i      (det_valid_i && gather_ready),
    .tok_ready_o      (queue_ready),
    .tok_i            (det_i),
    .dec_valid_i      (dec_valid),
    .dec_ready_o      (dec_ready),
    .dec_doppler_i    (dec_doppler),
    .dec_ambig_i      (dec_ambig),
    .credit_o         (credit),
    .take_i           (take),
    .res_valid_i      (res_valid),
    .res_second_i     (res_second),
    .res_ovf_i        (res_ovf),
    .res_azimuth_i    (res_azimuth),
    .res_elevation_i  (res_elevation),
    .end_done_i       (snap_done_o),
    .axi_err_i        (axi_err),
    .axi_err_slot_i   (axi_err_slot),
    .format_err_i     (format_err),
    .format_err_slot_i(format_err_slot),
    .rec_valid_o      (rec_valid_o),
    .rec_ready_i      (rec_ready_i),
    .rec_o            (rec_o),
    .err_valid_o      (err_valid_o),
    .err_slot_o       (err_slot_o),
    .err_flags_o      (err_flags_o)
  );

  // CHECKS
  `SGR_ASSERT_KNOWN(det_ready_known, det_ready_o)
  `SGR_ASSERT(det_held, det_valid_i && !det_ready_o |=> det_valid_i && $stable(det_i))
  `SGR_ASSERT(rec_held, rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(rec_o))
  `SGR_ASSERT(req_held, rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(rd_req_o))

endmodule
