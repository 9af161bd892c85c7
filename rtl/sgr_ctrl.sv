// Registers, profiles, coefficient tables and the frame sequencer.
module sgr_ctrl
  import sgr_pkg::*;
(
  input  logic                                           clk_i,
  input  logic                                           rst_ni,
  // APB4 SLAVE
  input  logic                                           psel_i,
  input  logic                                           penable_i,
  input  logic                                           pwrite_i,
  input  logic [APB_ADDR_W-1:0]                          paddr_i,
  input  logic [APB_DATA_W-1:0]                          pwdata_i,
  input  logic [3:0]                                     pstrb_i,
  input  logic [2:0]                                     pprot_i,
  output logic [APB_DATA_W-1:0]                          prdata_o,
  output logic                                           pready_o,
  output logic                                           pslverr_o,
  output logic                                           irq_o,
  // FRAME START FROM INGRESS
  input  logic                                           frame_start_i,
  output logic                                           frame_grant_o,
  output logic                                           frame_slot_o,
  output logic [FRAME_W-1:0]                             frame_num_o,
  output profile_t                                       frame_prof_o,
  input  logic                                           frame_abort_i,
  input  logic                                           frame_abort_slot_i,
  input  logic                                           frame_end_i,
  input  logic                                           frame_end_slot_i,
  input  logic [31:0]                                    frame_end_sat_i,
  // SLOT CONTEXTS AND PROGRESS
  output frame_ctx_t [1:0]                               ctx_o,
  output err_flags_t [1:0]                               slot_err_o,
  output logic [1:0][31:0]                               slot_sat_o,
  output logic [1:0]                                     dop_done_o,
  output logic [1:0][RANGE_W:0]                          wm_o,
  // FRONT END COMPLETION
  input  logic                                           front_done_i,
  input  logic                                           front_done_slot_i,
  input  logic                                           abort_done_i,
  input  logic                                           abort_done_slot_i,
  // BACK END
  output logic                                           dop_frame_valid_o,
  input  logic                                           dop_frame_ready_i,
  output logic                                           dop_frame_slot_o,
  input  logic                                           wm_valid_i,
  input  logic                                           wm_slot_i,
  input  logic [RANGE_W:0]                               wm_count_i,
  input  logic                                           snap_done_i,
  input  logic                                           snap_done_slot_i,
  input  logic                                           hdr_done_i,
  input  logic                                           hdr_done_slot_i,
  // FRAME ERRORS FROM CUBE WRITER, DOPPLER AND ANGLE
  input  logic [2:0]                                     err_valid_i,
  input  logic [2:0]                                     err_slot_i,
  input  err_flags_t [2:0]                               err_flags_i,
  // RING
  output addr_t                                          ring_base_o,
  output logic [31:0]                                    ring_size_o,
  output logic [31:0]                                    ring_rd_ptr_o,
  input  logic [31:0]                                    ring_wr_ptr_i,
  input  logic                                           ring_full_i,
  // MEMORY PORT STATUS
  input  logic                                           mem_err_valid_i,
  input  logic                                           mem_err_write_i,
  input  logic [1:0]                                     mem_err_client_i,
  input  logic [1:0]                                     mem_err_resp_i,
  input  addr_t                                          mem_err_addr_i,
  input  logic [NUM_WR_CLIENTS+NUM_RD_CLIENTS-1:0][31:0] mem_stat_beats_i,
  input  logic [NUM_WR_CLIENTS+NUM_RD_CLIENTS-1:0][31:0] mem_stat_bursts_i,
  input  logic [NUM_WR_CLIENTS+NUM_RD_CLIENTS-1:0][31:0] mem_stat_active_i,
  input  logic                                           mem_idle_i,
  // INGRESS STATUS
  input  logic [NUM_RX-1:0][15:0]                        sat_count_i,
  input  logic                                           ingress_busy_i,
  // TABLE READ PORTS
  input  logic                                           rwin_rd_en_i,
  input  logic                                           rwin_bank_i,
  input  logic [RANGE_W-1:0]                             rwin_addr_i,
  output logic [15:0]                                    rwin_data_o,
  input  logic                                           dwin_rd_en_i,
  input  logic                                           dwin_bank_i,
  input  logic [LOOP_W-1:0]                              dwin_addr_i,
  output logic [15:0]                                    dwin_data_o,
  input  logic                                           cal_rd_en_i,
  input  logic                                           cal_bank_i,
  input  logic [VCH_W-1:0]                               cal_addr_i,
  output cplx_t                                          cal_data_o,
  input  logic                                           map_rd_en_i,
  input  logic                                           map_bank_i,
  input  logic [VCH_W-1:0]                               map_addr_i,
  output logic [15:0]                                    map_data_o
);

  assign prdata_o = '0;
  assign pready_o = '0;
  assign pslverr_o = '0;
  assign irq_o = '0;
  assign frame_grant_o = '0;
  assign frame_slot_o = '0;
  assign frame_num_o = '0;
  assign frame_prof_o = '0;
  assign ctx_o = '0;
  assign slot_err_o = '0;
  assign slot_sat_o = '0;
  assign dop_done_o = '0;
  assign wm_o = '0;
  assign dop_frame_valid_o = '0;
  assign dop_frame_slot_o = '0;
  assign ring_base_o = '0;
  assign ring_size_o = '0;
  assign ring_rd_ptr_o = '0;
  assign rwin_data_o = '0;
  assign dwin_data_o = '0;
  assign cal_data_o = '0;
  assign map_data_o = '0;

endmodule
