// Top level of the radar signal processor.
module sgr_top
  import sgr_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  // SAMPLE PORTS
  input  logic [ NUM_PORTS-1:0]                  s_axis_tvalid_i,
  output logic [ NUM_PORTS-1:0]                  s_axis_tready_o,
  input  logic [ NUM_PORTS-1:0][AXIS_DATA_W-1:0] s_axis_tdata_i,
  input  logic [ NUM_PORTS-1:0][AXIS_USER_W-1:0] s_axis_tuser_i,
  input  logic [ NUM_PORTS-1:0]                  s_axis_tlast_i,
  // AXI4 MASTER
  output logic [  AXI_ID_W-1:0]                  m_axi_awid_o,
  output logic [AXI_ADDR_W-1:0]                  m_axi_awaddr_o,
  output logic [ AXI_LEN_W-1:0]                  m_axi_awlen_o,
  output logic [           2:0]                  m_axi_awsize_o,
  output logic [           1:0]                  m_axi_awburst_o,
  output logic [           3:0]                  m_axi_awcache_o,
  output logic [           2:0]                  m_axi_awprot_o,
  output logic                                   m_axi_awvalid_o,
  input  logic                                   m_axi_awready_i,
  output logic [AXI_DATA_W-1:0]                  m_axi_wdata_o,
  output logic [AXI_STRB_W-1:0]                  m_axi_wstrb_o,
  output logic                                   m_axi_wlast_o,
  output logic                                   m_axi_wvalid_o,
  input  logic                                   m_axi_wready_i,
  input  logic [  AXI_ID_W-1:0]                  m_axi_bid_i,
  input  logic [           1:0]                  m_axi_bresp_i,
  input  logic                                   m_axi_bvalid_i,
  output logic                                   m_axi_bready_o,
  output logic [  AXI_ID_W-1:0]                  m_axi_arid_o,
  output logic [AXI_ADDR_W-1:0]                  m_axi_araddr_o,
  output logic [ AXI_LEN_W-1:0]                  m_axi_arlen_o,
  output logic [           2:0]                  m_axi_arsize_o,
  output logic [           1:0]                  m_axi_arburst_o,
  output logic [           3:0]                  m_axi_arcache_o,
  output logic [           2:0]                  m_axi_arprot_o,
  output logic                                   m_axi_arvalid_o,
  input  logic                                   m_axi_arready_i,
  input  logic [  AXI_ID_W-1:0]                  m_axi_rid_i,
  input  logic [AXI_DATA_W-1:0]                  m_axi_rdata_i,
  input  logic [           1:0]                  m_axi_rresp_i,
  input  logic                                   m_axi_rlast_i,
  input  logic                                   m_axi_rvalid_i,
  output logic                                   m_axi_rready_o,
  // APB4 SLAVE
  input  logic                                   psel_i,
  input  logic                                   penable_i,
  input  logic                                   pwrite_i,
  input  logic [APB_ADDR_W-1:0]                  paddr_i,
  input  logic [APB_DATA_W-1:0]                  pwdata_i,
  input  logic [           3:0]                  pstrb_i,
  input  logic [           2:0]                  pprot_i,
  output logic [APB_DATA_W-1:0]                  prdata_o,
  output logic                                   pready_o,
  output logic                                   pslverr_o,
  // INTERRUPT
  output logic                                   irq_o
);

  logic                                           rst_n;

  // FRAME HANDSHAKES
  logic                                           frame_start_next;
  logic                                           frame_start;
  logic                                           frame_grant;
  logic                                           frame_slot;
  logic          [        FRAME_W-1:0]            frame_num;
  profile_t                                       frame_prof;
  logic                                           frame_abort;
  logic                                           frame_abort_slot;
  logic          [        FRAME_W-1:0]            frame_abort_num;
  abort_reason_t                                  frame_abort_reason;
  err_flags_t                                     frame_abort_flags;
  logic                                           frame_end;
  logic                                           frame_end_slot;
  logic          [               31:0]            frame_end_sat;
  logic          [         NUM_RX-1:0][     15:0] sat_count;
  logic                                           ingress_busy;
  logic          [               31:0]            dropped_beats;
  logic          [               31:0]            excess_chirps;

  frame_ctx_t    [                1:0]            ctx;
  err_flags_t    [                1:0]            slot_err;
  logic          [                1:0][     31:0] slot_sat;
  logic          [                1:0]            dop_done;
  logic          [                1:0][RANGE_W:0] wm;

  // FRONT END STREAMS
  logic                                           pair_valid;
  logic                                           pair_ready;
  pair_beat_t                                     pair_beat;
  logic                                           lane_valid;
  logic                                           lane_ready;
  lane_beat_t                                     lane_beat;
  logic                                           bin_valid;
  logic                                           bin_ready;
  bin_beat_t                                      bin_beat;

  logic                                           front_done;
  logic                                           front_done_slot;
  logic                                           abort_done;
  logic                                           abort_done_slot;

  // BACK END STREAMS
  logic                                           dop_frame_valid;
  logic                                           dop_frame_ready;
  logic                                           dop_frame_slot;
  logic                                           pow_valid;
  logic                                           pow_ready;
  power_beat_t                                    pow_beat;
  logic                                           cfar_valid;
  logic                                           cfar_ready;
  det_beat_t                                      cfar_beat;
  logic                                           list_valid;
  logic                                           list_ready;
  det_beat_t                                      list_beat;
  logic                                           rec_valid;
  logic                                           rec_ready;
  rec_beat_t                                      rec_beat;

  logic                                           wm_valid;
  logic                                           wm_slot;
  logic          [          RANGE_W:0]            wm_count;
  logic                                           snap_done;
  logic                                           snap_done_slot;
  logic                                           hdr_done;
  logic                                           hdr_done_slot;

  // FRAME ERROR EVENTS: CUBE WRITER, DOPPLER, ANGLE, INGRESS
  logic          [NUM_ERR_SOURCES-1:0]            err_valid;
  logic          [NUM_ERR_SOURCES-1:0]            err_slot;
  err_flags_t    [NUM_ERR_SOURCES-1:0]            err_flags;
  logic          [NUM_ERR_SOURCES-1:0]            err_status_only;

  // Cube writer, Doppler and angle report only while their frame holds its slot
  assign err_status_only[2:0] = '0;

  // ECC OF THE CHIRP, TILE AND PLANE MEMORIES
  ecc_inject_t   [   NUM_ECC_MEMS-1:0]            ecc_inject;
  ecc_event_t    [   NUM_ECC_MEMS-1:0]            ecc_event;

  // INTERFERENCE REPAIR COUNTS
  logic                                           repair_count_valid;
  repair_count_t                                  repair_count;


  // LIST OVERFLOW
  logic                                           list_overflow;

  assign list_overflow = list_valid && list_ready && (list_beat.kind == TOKEN_END)
                      && list_beat.overflow;

  // SLOT RUN COUNTS FOR THE HEADER
  logic     [                              1:0][15:0] slot_runs;

  // RING
  addr_t                                              ring_base;
  logic     [                             31:0]       ring_size;
  logic     [                             31:0]       ring_rd_ptr;
  logic     [                             31:0]       ring_wr_ptr;
  logic                                               ring_full;

  // TABLE READS
  logic                                               rwin_rd_en;
  logic                                               rwin_bank;
  logic     [                      RANGE_W-1:0]       rwin_addr;
  logic     [                             15:0]       rwin_data;
  logic                                               dwin_rd_en;
  logic                                               dwin_bank;
  logic     [                       LOOP_W-1:0]       dwin_addr;
  logic     [                             15:0]       dwin_data;
  logic                                               cal_rd_en;
  logic                                               cal_bank;
  logic     [                        VCH_W-1:0]       cal_addr;
  cplx_t                                              cal_data;
  logic                                               map_rd_en;
  logic                                               map_bank;
  logic     [                        VCH_W-1:0]       map_addr;
  logic     [                             15:0]       map_data;

  // MEMORY PORT CLIENTS
  logic     [               NUM_WR_CLIENTS-1:0]       wr_req_valid;
  logic     [               NUM_WR_CLIENTS-1:0]       wr_req_ready;
  wr_req_t  [               NUM_WR_CLIENTS-1:0]       wr_req;
  beat_t    [               NUM_WR_CLIENTS-1:0]       wr_data;
  strb_t    [               NUM_WR_CLIENTS-1:0]       wr_strb;
  logic     [               NUM_WR_CLIENTS-1:0]       wr_data_pop;
  logic     [               NUM_WR_CLIENTS-1:0]       wr_done;
  logic     [               NUM_WR_CLIENTS-1:0]       wr_err;
  logic     [               NUM_RD_CLIENTS-1:0]       rd_req_valid;
  logic     [               NUM_RD_CLIENTS-1:0]       rd_req_ready;
  rd_req_t  [               NUM_RD_CLIENTS-1:0]       rd_req;
  logic     [               NUM_RD_CLIENTS-1:0]       rd_resp_valid;
  rd_resp_t                                           rd_resp;

  logic                                               mem_err_valid;
  logic                                               mem_err_write;
  logic     [                     CLIENT_W-1:0]       mem_err_client;
  logic     [                              1:0]       mem_err_resp;
  addr_t                                              mem_err_addr;
  logic     [NUM_WR_CLIENTS+NUM_RD_CLIENTS-1:0][31:0] mem_stat_beats;
  logic     [NUM_WR_CLIENTS+NUM_RD_CLIENTS-1:0][31:0] mem_stat_bursts;
  logic     [NUM_WR_CLIENTS+NUM_RD_CLIENTS-1:0][31:0] mem_stat_active;
  logic                                               mem_idle;

  sgr_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // FRONT END
  sgr_ingress u_ingress (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .s_axis_tvalid_i     (s_axis_tvalid_i),
    .s_axis_tready_o     (s_axis_tready_o),
    .s_axis_tdata_i      (s_axis_tdata_i),
    .s_axis_tuser_i      (s_axis_tuser_i),
    .s_axis_tlast_i      (s_axis_tlast_i),
    .frame_start_next_o  (frame_start_next),
    .frame_start_o       (frame_start),
    .frame_grant_i       (frame_grant),
    .frame_slot_i        (frame_slot),
    .frame_num_i         (frame_num),
    .frame_prof_i        (frame_prof),
    .frame_abort_o       (frame_abort),
    .frame_abort_slot_o  (frame_abort_slot),
    .frame_abort_num_o   (frame_abort_num),
    .frame_abort_reason_o(frame_abort_reason),
    .frame_abort_flags_o (frame_abort_flags),
    .frame_end_o         (frame_end),
    .frame_end_slot_o    (frame_end_slot),
    .frame_end_sat_o     (frame_end_sat),
    .beat_valid_o        (pair_valid),
    .beat_ready_i        (pair_ready),
    .beat_o              (pair_beat),
    .sat_count_o         (sat_count),
    .dropped_beats_o     (dropped_beats),
    .excess_chirps_o     (excess_chirps),
    .err_valid_o         (err_valid[3]),
    .err_slot_o          (err_slot[3]),
    .err_flags_o         (err_flags[3]),
    .err_status_only_o   (err_status_only[3]),
    .busy_o              (ingress_busy),
    .ecc_inject_i        (ecc_inject[ECC_CHIRP]),
    .ecc_event_o         (ecc_event[ECC_CHIRP])
  );

  sgr_repair u_repair (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .ctx_i               (ctx),
    .in_valid_i          (pair_valid),
    .in_ready_o          (pair_ready),
    .in_i                (pair_beat),
    .out_valid_o         (lane_valid),
    .out_ready_i         (lane_ready),
    .out_o               (lane_beat),
    .rwin_rd_en_o        (rwin_rd_en),
    .rwin_bank_o         (rwin_bank),
    .rwin_addr_o         (rwin_addr),
    .rwin_data_i         (rwin_data),
    .repair_count_valid_o(repair_count_valid),
    .repair_count_o      (repair_count)
  );

  sgr_range_fft u_range_fft (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .ctx_i      (ctx),
    .in_valid_i (lane_valid),
    .in_ready_o (lane_ready),
    .in_i       (lane_beat),
    .out_valid_o(bin_valid),
    .out_ready_i(bin_ready),
    .out_o      (bin_beat)
  );

  sgr_cube_writer u_cube_writer (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .ctx_i            (ctx),
    .in_valid_i       (bin_valid),
    .in_ready_o       (bin_ready),
    .in_i             (bin_beat),
    .grant_i          (frame_grant),
    .grant_slot_i     (frame_slot),
    .abort_i          (frame_abort),
    .abort_slot_i     (frame_abort_slot),
    .abort_frame_i    (frame_abort_num),
    .wr_req_valid_o   (wr_req_valid[WR_CUBE]),
    .wr_req_ready_i   (wr_req_ready[WR_CUBE]),
    .wr_req_o         (wr_req[WR_CUBE]),
    .wr_data_o        (wr_data[WR_CUBE]),
    .wr_strb_o        (wr_strb[WR_CUBE]),
    .wr_data_pop_i    (wr_data_pop[WR_CUBE]),
    .wr_done_i        (wr_done[WR_CUBE]),
    .wr_err_i         (wr_err[WR_CUBE]),
    .front_done_o     (front_done),
    .front_done_slot_o(front_done_slot),
    .abort_done_o     (abort_done),
    .abort_done_slot_o(abort_done_slot),
    .err_valid_o      (err_valid[0]),
    .err_slot_o       (err_slot[0]),
    .err_flags_o      (err_flags[0]),
    .ecc_inject_i     (ecc_inject[ECC_TILE]),
    .ecc_event_o      (ecc_event[ECC_TILE])
  );

  // MEMORY PORT
  sgr_mem_port u_mem_port (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .wr_req_valid_i (wr_req_valid),
    .wr_req_ready_o (wr_req_ready),
    .wr_req_i       (wr_req),
    .wr_data_i      (wr_data),
    .wr_strb_i      (wr_strb),
    .wr_data_pop_o  (wr_data_pop),
    .wr_done_o      (wr_done),
    .wr_err_o       (wr_err),
    .rd_req_valid_i (rd_req_valid),
    .rd_req_ready_o (rd_req_ready),
    .rd_req_i       (rd_req),
    .rd_resp_valid_o(rd_resp_valid),
    .rd_resp_o      (rd_resp),
    .err_valid_o    (mem_err_valid),
    .err_write_o    (mem_err_write),
    .err_client_o   (mem_err_client),
    .err_resp_o     (mem_err_resp),
    .err_addr_o     (mem_err_addr),
    .stat_beats_o   (mem_stat_beats),
    .stat_bursts_o  (mem_stat_bursts),
    .stat_active_o  (mem_stat_active),
    .idle_o         (mem_idle),
    .m_axi_awid_o   (m_axi_awid_o),
    .m_axi_awaddr_o (m_axi_awaddr_o),
    .m_axi_awlen_o  (m_axi_awlen_o),
    .m_axi_awsize_o (m_axi_awsize_o),
    .m_axi_awburst_o(m_axi_awburst_o),
    .m_axi_awcache_o(m_axi_awcache_o),
    .m_axi_awprot_o (m_axi_awprot_o),
    .m_axi_awvalid_o(m_axi_awvalid_o),
    .m_axi_awready_i(m_axi_awready_i),
    .m_axi_wdata_o  (m_axi_wdata_o),
    .m_axi_wstrb_o  (m_axi_wstrb_o),
    .m_axi_wlast_o  (m_axi_wlast_o),
    .m_axi_wvalid_o (m_axi_wvalid_o),
    .m_axi_wready_i (m_axi_wready_i),
    .m_axi_bid_i    (m_axi_bid_i),
    .m_axi_bresp_i  (m_axi_bresp_i),
    .m_axi_bvalid_i (m_axi_bvalid_i),
    .m_axi_bready_o (m_axi_bready_o),
    .m_axi_arid_o   (m_axi_arid_o),
    .m_axi_araddr_o (m_axi_araddr_o),
    .m_axi_arlen_o  (m_axi_arlen_o),
    .m_axi_arsize_o (m_axi_arsize_o),
    .m_axi_arburst_o(m_axi_arburst_o),
    .m_axi_arcache_o(m_axi_arcache_o),
    .m_axi_arprot_o (m_axi_arprot_o),
    .m_axi_arvalid_o(m_axi_arvalid_o),
    .m_axi_arready_i(m_axi_arready_i),
    .m_axi_rid_i    (m_axi_rid_i),
    .m_axi_rdata_i  (m_axi_rdata_i),
    .m_axi_rresp_i  (m_axi_rresp_i),
    .m_axi_rlast_i  (m_axi_rlast_i),
    .m_axi_rvalid_i (m_axi_rvalid_i),
    .m_axi_rready_o (m_axi_rready_o)
  );

  // BACK END
  sgr_doppler u_doppler (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .ctx_i          (ctx),
    .frame_valid_i  (dop_frame_valid),
    .frame_ready_o  (dop_frame_ready),
    .frame_slot_i   (dop_frame_slot),
    .rd_req_valid_o (rd_req_valid[RD_DOPPLER]),
    .rd_req_ready_i (rd_req_ready[RD_DOPPLER]),
    .rd_req_o       (rd_req[RD_DOPPLER]),
    .rd_resp_valid_i(rd_resp_valid[RD_DOPPLER]),
    .rd_resp_i      (rd_resp),
    .wr_req_valid_o (wr_req_valid[WR_DOPPLER]),
    .wr_req_ready_i (wr_req_ready[WR_DOPPLER]),
    .wr_req_o       (wr_req[WR_DOPPLER]),
    .wr_data_o      (wr_data[WR_DOPPLER]),
    .wr_strb_o      (wr_strb[WR_DOPPLER]),
    .wr_data_pop_i  (wr_data_pop[WR_DOPPLER]),
    .wr_done_i      (wr_done[WR_DOPPLER]),
    .wr_err_i       (wr_err[WR_DOPPLER]),
    .dwin_rd_en_o   (dwin_rd_en),
    .dwin_bank_o    (dwin_bank),
    .dwin_addr_o    (dwin_addr),
    .dwin_data_i    (dwin_data),
    .pow_valid_o    (pow_valid),
    .pow_ready_i    (pow_ready),
    .pow_o          (pow_beat),
    .wm_valid_o     (wm_valid),
    .wm_slot_o      (wm_slot),
    .wm_count_o     (wm_count),
    .err_valid_o    (err_valid[1]),
    .err_slot_o     (err_slot[1]),
    .err_flags_o    (err_flags[1]),
    .ecc_inject_i   (ecc_inject[ECC_PLANE]),
    .ecc_event_o    (ecc_event[ECC_PLANE])
  );

  sgr_cfar u_cfar (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .ctx_i      (ctx),
    .pow_valid_i(pow_valid),
    .pow_ready_o(pow_ready),
    .pow_i      (pow_beat),
    .det_valid_o(cfar_valid),
    .det_ready_i(cfar_ready),
    .det_o      (cfar_beat)
  );

  sgr_det_list u_det_list (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (cfar_valid),
    .in_ready_o (cfar_ready),
    .in_i       (cfar_beat),
    .out_valid_o(list_valid),
    .out_ready_i(list_ready),
    .out_o      (list_beat)
  );

  sgr_angle u_angle (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .ctx_i           (ctx),
    .wm_i            (wm),
    .det_valid_i     (list_valid),
    .det_ready_o     (list_ready),
    .det_i           (list_beat),
    .rd_req_valid_o  (rd_req_valid[RD_ANGLE]),
    .rd_req_ready_i  (rd_req_ready[RD_ANGLE]),
    .rd_req_o        (rd_req[RD_ANGLE]),
    .rd_resp_valid_i (rd_resp_valid[RD_ANGLE]),
    .rd_resp_i       (rd_resp),
    .cal_rd_en_o     (cal_rd_en),
    .cal_bank_o      (cal_bank),
    .cal_addr_o      (cal_addr),
    .cal_data_i      (cal_data),
    .map_rd_en_o     (map_rd_en),
    .map_bank_o      (map_bank),
    .map_addr_o      (map_addr),
    .map_data_i      (map_data),
    .rec_valid_o     (rec_valid),
    .rec_ready_i     (rec_ready),
    .rec_o           (rec_beat),
    .snap_done_o     (snap_done),
    .snap_done_slot_o(snap_done_slot),
    .err_valid_o     (err_valid[2]),
    .err_slot_o      (err_slot[2]),
    .err_flags_o     (err_flags[2])
  );

  sgr_pcloud u_pcloud (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .ctx_i          (ctx),
    .slot_err_i     (slot_err),
    .slot_sat_i     (slot_sat),
    .slot_runs_i    (slot_runs),
    .dop_done_i     (dop_done),
    .ring_base_i    (ring_base),
    .ring_size_i    (ring_size),
    .ring_rd_ptr_i  (ring_rd_ptr),
    .ring_wr_ptr_o  (ring_wr_ptr),
    .ring_full_o    (ring_full),
    .rec_valid_i    (rec_valid),
    .rec_ready_o    (rec_ready),
    .rec_i          (rec_beat),
    .wr_req_valid_o (wr_req_valid[WR_PCLOUD]),
    .wr_req_ready_i (wr_req_ready[WR_PCLOUD]),
    .wr_req_o       (wr_req[WR_PCLOUD]),
    .wr_data_o      (wr_data[WR_PCLOUD]),
    .wr_strb_o      (wr_strb[WR_PCLOUD]),
    .wr_data_pop_i  (wr_data_pop[WR_PCLOUD]),
    .wr_done_i      (wr_done[WR_PCLOUD]),
    .wr_err_i       (wr_err[WR_PCLOUD]),
    .hdr_done_o     (hdr_done),
    .hdr_done_slot_o(hdr_done_slot)
  );

  // CONTROL
  sgr_ctrl u_ctrl (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .psel_i              (psel_i),
    .penable_i           (penable_i),
    .pwrite_i            (pwrite_i),
    .paddr_i             (paddr_i),
    .pwdata_i            (pwdata_i),
    .pstrb_i             (pstrb_i),
    .pprot_i             (pprot_i),
    .prdata_o            (prdata_o),
    .pready_o            (pready_o),
    .pslverr_o           (pslverr_o),
    .irq_o               (irq_o),
    .frame_start_next_i  (frame_start_next),
    .frame_start_i       (frame_start),
    .frame_grant_o       (frame_grant),
    .frame_slot_o        (frame_slot),
    .frame_num_o         (frame_num),
    .frame_prof_o        (frame_prof),
    .frame_abort_i       (frame_abort),
    .frame_abort_slot_i  (frame_abort_slot),
    .frame_abort_reason_i(frame_abort_reason),
    .frame_abort_flags_i (frame_abort_flags),
    .frame_end_i         (frame_end),
    .frame_end_slot_i    (frame_end_slot),
    .frame_end_sat_i     (frame_end_sat),
    .ctx_o               (ctx),
    .slot_err_o          (slot_err),
    .slot_sat_o          (slot_sat),
    .slot_runs_o         (slot_runs),
    .dop_done_o          (dop_done),
    .wm_o                (wm),
    .front_done_i        (front_done),
    .front_done_slot_i   (front_done_slot),
    .abort_done_i        (abort_done),
    .abort_done_slot_i   (abort_done_slot),
    .dop_frame_valid_o   (dop_frame_valid),
    .dop_frame_ready_i   (dop_frame_ready),
    .dop_frame_slot_o    (dop_frame_slot),
    .wm_valid_i          (wm_valid),
    .wm_slot_i           (wm_slot),
    .wm_count_i          (wm_count),
    .snap_done_i         (snap_done),
    .snap_done_slot_i    (snap_done_slot),
    .hdr_done_i          (hdr_done),
    .hdr_done_slot_i     (hdr_done_slot),
    .err_valid_i         (err_valid),
    .err_slot_i          (err_slot),
    .err_flags_i         (err_flags),
    .err_status_only_i   (err_status_only),
    .list_overflow_i     (list_overflow),
    .ecc_inject_o        (ecc_inject),
    .ecc_event_i         (ecc_event),
    .repair_count_valid_i(repair_count_valid),
    .repair_count_i      (repair_count),
    .ring_base_o         (ring_base),
    .ring_size_o         (ring_size),
    .ring_rd_ptr_o       (ring_rd_ptr),
    .ring_wr_ptr_i       (ring_wr_ptr),
    .ring_full_i         (ring_full),
    .mem_err_valid_i     (mem_err_valid),
    .mem_err_write_i     (mem_err_write),
    .mem_err_client_i    (mem_err_client),
    .mem_err_resp_i      (mem_err_resp),
    .mem_err_addr_i      (mem_err_addr),
    .mem_stat_beats_i    (mem_stat_beats),
    .mem_stat_bursts_i   (mem_stat_bursts),
    .mem_stat_active_i   (mem_stat_active),
    .mem_idle_i          (mem_idle),
    .sat_count_i         (sat_count),
    .ingress_busy_i      (ingress_busy),
    .dropped_beats_i     (dropped_beats),
    .excess_chirps_i     (excess_chirps),
    .rwin_rd_en_i        (rwin_rd_en),
    .rwin_bank_i         (rwin_bank),
    .rwin_addr_i         (rwin_addr),
    .rwin_data_o         (rwin_data),
    .dwin_rd_en_i        (dwin_rd_en),
    .dwin_bank_i         (dwin_bank),
    .dwin_addr_i         (dwin_addr),
    .dwin_data_o         (dwin_data),
    .cal_rd_en_i         (cal_rd_en),
    .cal_bank_i          (cal_bank),
    .cal_addr_i          (cal_addr),
    .cal_data_o          (cal_data),
    .map_rd_en_i         (map_rd_en),
    .map_bank_i          (map_bank),
    .map_addr_i          (map_addr),
    .map_data_o          (map_data)
  );

endmodule
