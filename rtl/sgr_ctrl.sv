// Registers, profiles, coefficient tables and the frame sequencer.
module sgr_ctrl
  import sgr_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  // APB4 SLAVE
  input logic psel_i,
  input logic penable_i,
  input logic pwrite_i,
  input logic [APB_ADDR_W-1:0] paddr_i,
  input logic [APB_DATA_W-1:0] pwdata_i,
  input logic [3:0] pstrb_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [2:0] pprot_i,  // ignored by the register file
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [APB_DATA_W-1:0] prdata_o,
  output logic pready_o,
  output logic pslverr_o,
  output logic irq_o,
  // FRAME START FROM INGRESS
  input logic frame_start_next_i,  // frame_start_i of the next cycle
  input logic frame_start_i,
  output logic frame_grant_o,
  output logic frame_slot_o,
  output logic [FRAME_W-1:0] frame_num_o,
  output profile_t frame_prof_o,
  input logic frame_abort_i,
  input logic frame_abort_slot_i,
  input abort_reason_t frame_abort_reason_i,
  input err_flags_t frame_abort_flags_i,
  input logic frame_end_i,
  input logic frame_end_slot_i,
  input logic [31:0] frame_end_sat_i,
  // SLOT CONTEXTS AND PROGRESS
  output frame_ctx_t [1:0] ctx_o,
  output err_flags_t [1:0] slot_err_o,
  output logic [1:0][31:0] slot_sat_o,
  output logic [1:0][15:0] slot_runs_o,
  output logic [1:0] dop_done_o,
  output logic [1:0][RANGE_W:0] wm_o,
  // FRONT END COMPLETION
  input logic front_done_i,
  input logic front_done_slot_i,
  input logic abort_done_i,
  input logic abort_done_slot_i,
  // BACK END
  output logic dop_frame_valid_o,
  input logic dop_frame_ready_i,
  output logic dop_frame_slot_o,
  input logic wm_valid_i,
  input logic wm_slot_i,
  input logic [RANGE_W:0] wm_count_i,
  input logic snap_done_i,
  input logic snap_done_slot_i,
  input logic hdr_done_i,
  input logic hdr_done_slot_i,
  // FRAME ERRORS FROM CUBE WRITER, DOPPLER AND ANGLE
  input logic [NUM_ERR_SOURCES-1:0] err_valid_i,
  input logic [NUM_ERR_SOURCES-1:0] err_slot_i,
  input err_flags_t [NUM_ERR_SOURCES-1:0] err_flags_i,
  input logic [NUM_ERR_SOURCES-1:0] err_status_only_i,  // ERR_STATUS only, not the slot's flags
  input logic list_overflow_i,
  // ECC OF THE CHIRP, TILE AND PLANE MEMORIES
  output ecc_inject_t [NUM_ECC_MEMS-1:0] ecc_inject_o,
  input ecc_event_t [NUM_ECC_MEMS-1:0] ecc_event_i,
  // INTERFERENCE REPAIR COUNTS
  input logic repair_count_valid_i,
  input repair_count_t repair_count_i,
  // RING
  output addr_t ring_base_o,
  output logic [31:0] ring_size_o,
  output logic [31:0] ring_rd_ptr_o,
  input logic [31:0] ring_wr_ptr_i,
  input logic ring_full_i,
  // MEMORY PORT STATUS
  input logic mem_err_valid_i,
  input logic mem_err_write_i,
  input logic [CLIENT_W-1:0] mem_err_client_i,
  input logic [1:0] mem_err_resp_i,
  input addr_t mem_err_addr_i,
  input logic [NUM_WR_CLIENTS+NUM_RD_CLIENTS-1:0][31:0] mem_stat_beats_i,
  input logic [NUM_WR_CLIENTS+NUM_RD_CLIENTS-1:0][31:0] mem_stat_bursts_i,
  input logic [NUM_WR_CLIENTS+NUM_RD_CLIENTS-1:0][31:0] mem_stat_active_i,
  input logic mem_idle_i,
  // INGRESS STATUS
  input logic [NUM_RX-1:0][15:0] sat_count_i,
  input logic ingress_busy_i,
  input logic [31:0] dropped_beats_i,
  input logic [31:0] excess_chirps_i,
  // TABLE READ PORTS
  input logic rwin_rd_en_i,
  input logic rwin_bank_i,
  input logic [RANGE_W-1:0] rwin_addr_i,
  output logic [15:0] rwin_data_o,
  input logic dwin_rd_en_i,
  input logic dwin_bank_i,
  input logic [LOOP_W-1:0] dwin_addr_i,
  output logic [15:0] dwin_data_o,
  input logic cal_rd_en_i,
  input logic cal_bank_i,
  input logic [VCH_W-1:0] cal_addr_i,
  output cplx_t cal_data_o,
  input logic map_rd_en_i,
  input logic map_bank_i,
  input logic [VCH_W-1:0] map_addr_i,
  output logic [15:0] map_data_o
);

  `include "sgr_assert.svh"

  localparam int unsigned INDEX_W = (RANGE_W > VCH_W) ? RANGE_W : VCH_W;

  // CONFIGURATION
  logic                      enable;
  logic                      config_valid;
  profile_t                  committed;
  addr_t       [        1:0] cube_base;
  logic        [       31:0] cube_size;
  addr_t       [        1:0] power_base;
  logic        [       31:0] power_size;

  // SEQUENCER EVENTS
  logic                      config_valid_next;
  logic                      frame_grant_next;
  logic                      grant_ready_next;
  slot_state_e [        1:0] slot_state;
  logic                      refuse;
  logic        [        2:0] refuse_reason;
  logic        [FRAME_W-1:0] done_frame;
  logic                      idle;

  // TABLE ACCESS
  logic                      table_en;
  logic                      table_write;
  logic        [        1:0] table_id;
  logic                      table_bank;
  logic        [INDEX_W-1:0] table_index;
  logic        [       31:0] table_wdata;
  logic        [       31:0] table_rdata;
  logic                      table_locked;

  // STATUS REGISTERS
  localparam int unsigned NUM_STATS = NUM_WR_CLIENTS + NUM_RD_CLIENTS;

  logic [            31:0]              wdata;
  logic                                 err_clear;
  logic                                 err_enable_write;
  logic                                 irq_clear;
  logic                                 irq_enable_write;
  logic                                 stat_snapshot;
  logic                                 stat_clear;
  logic                                 ecc_inject_write;
  logic [NUM_ECC_MEMS-1:0]              ecc_clear;
  logic [            31:0]              err_status;
  logic [            31:0]              err_enable;
  logic [             2:0]              irq_status;
  logic [             2:0]              irq_enable;
  logic [            31:0]              ecc_inject;
  logic [NUM_ECC_MEMS-1:0][       31:0] ecc_corrected;
  logic [NUM_ECC_MEMS-1:0][       31:0] ecc_uncorrected;
  logic [NUM_ECC_MEMS-1:0][       31:0] ecc_err_addr;
  logic                                 ecc_corrected_any;
  logic                                 ecc_double_any;
  logic [   NUM_STATS-1:0][       31:0] stat_beats;
  logic [   NUM_STATS-1:0][       31:0] stat_bursts;
  logic [   NUM_STATS-1:0][       31:0] stat_active;
  logic [            31:0]              repair_bursts;
  logic [            31:0]              repair_zeroed;
  logic [             1:0][FRAME_W-1:0] slot_frame;

  // A grant can follow an ENABLE clear by up to FRAME_REQ_LATENCY cycles while
  // its slot still reads FREE, so the grant cycle is not idle. Otherwise a
  // region write could land under the frame just granted.
  assign idle = (slot_state[0] == SLOT_FREE) && (slot_state[1] == SLOT_FREE) && !frame_grant_o
             && !ingress_busy_i && mem_idle_i;

  sgr_ctrl_apb u_apb (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .psel_i            (psel_i),
    .penable_i         (penable_i),
    .pwrite_i          (pwrite_i),
    .paddr_i           (paddr_i),
    .pwdata_i          (pwdata_i),
    .pstrb_i           (pstrb_i),
    .prdata_o          (prdata_o),
    .pready_o          (pready_o),
    .pslverr_o         (pslverr_o),
    .enable_o          (enable),
    .committed_o       (committed),
    .cube_base_o       (cube_base),
    .cube_size_o       (cube_size),
    .power_base_o      (power_base),
    .power_size_o      (power_size),
    .ring_base_o       (ring_base_o),
    .ring_size_o       (ring_size_o),
    .ring_rd_ptr_o     (ring_rd_ptr_o),
    .slot_state_i      (slot_state),
    .idle_i            (idle),
    .grant_i           (frame_grant_o),
    .grant_num_i       (frame_num_o),
    .refuse_i          (refuse),
    .abort_i           (frame_abort_i),
    .done_i            (hdr_done_i),
    .done_frame_i      (done_frame),
    .ring_wr_ptr_i     (ring_wr_ptr_i),
    .ring_full_i       (ring_full_i),
    .ingress_busy_i    (ingress_busy_i),
    .sat_count_i       (sat_count_i),
    .mem_err_valid_i   (mem_err_valid_i),
    .mem_err_write_i   (mem_err_write_i),
    .mem_err_client_i  (mem_err_client_i),
    .mem_err_resp_i    (mem_err_resp_i),
    .mem_err_addr_i    (mem_err_addr_i),
    .dropped_beats_i   (dropped_beats_i),
    .excess_chirps_i   (excess_chirps_i),
    .mem_stat_beats_i  (stat_beats),
    .mem_stat_bursts_i (stat_bursts),
    .mem_stat_active_i (stat_active),
    .repair_bursts_i   (repair_bursts),
    .repair_zeroed_i   (repair_zeroed),
    .err_status_i      (err_status),
    .err_enable_i      (err_enable),
    .irq_status_i      (irq_status),
    .irq_enable_i      (irq_enable),
    .ecc_inject_i      (ecc_inject),
    .ecc_corrected_i   (ecc_corrected),
    .ecc_uncorrected_i (ecc_uncorrected),
    .ecc_err_addr_i    (ecc_err_addr),
    .wdata_o           (wdata),
    .err_clear_o       (err_clear),
    .err_enable_write_o(err_enable_write),
    .irq_clear_o       (irq_clear),
    .irq_enable_write_o(irq_enable_write),
    .stat_snapshot_o   (stat_snapshot),
    .stat_clear_o      (stat_clear),
    .ecc_inject_write_o(ecc_inject_write),
    .ecc_clear_o       (ecc_clear),
    .table_en_o        (table_en),
    .table_write_o     (table_write),
    .table_id_o        (table_id),
    .table_bank_o      (table_bank),
    .table_index_o     (table_index),
    .table_wdata_o     (table_wdata),
    .table_rdata_i     (table_rdata),
    .table_locked_i    (table_locked)
  );

  sgr_ctrl_irq u_irq (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .err_clear_i       (err_clear),
    .err_enable_write_i(err_enable_write),
    .irq_clear_i       (irq_clear),
    .irq_enable_write_i(irq_enable_write),
    .wdata_i           (wdata),
    .refuse_i          (refuse),
    .refuse_reason_i   (refuse_reason),
    .abort_i           (frame_abort_i),
    .abort_reason_i    (frame_abort_reason_i),
    .abort_flags_i     (frame_abort_flags_i),
    .done_i            (hdr_done_i),
    .err_valid_i       (err_valid_i),
    .err_flags_i       (err_flags_i),
    .frame_end_i       (frame_end_i),
    .frame_end_sat_i   (frame_end_sat_i),
    .mem_err_valid_i   (mem_err_valid_i),
    .list_overflow_i   (list_overflow_i),
    .ecc_corrected_i   (ecc_corrected_any),
    .ecc_double_i      (ecc_double_any),
    .err_status_o      (err_status),
    .err_enable_o      (err_enable),
    .irq_status_o      (irq_status),
    .irq_enable_o      (irq_enable),
    .irq_o             (irq_o)
  );

  sgr_ctrl_ecc u_ecc (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .inject_write_i (ecc_inject_write),
    .clear_i        (ecc_clear),
    .wdata_i        (wdata),
    .ecc_inject_o   (ecc_inject_o),
    .ecc_event_i    (ecc_event_i),
    .inject_o       (ecc_inject),
    .corrected_o    (ecc_corrected),
    .uncorrected_o  (ecc_uncorrected),
    .err_addr_o     (ecc_err_addr),
    .corrected_any_o(ecc_corrected_any),
    .double_any_o   (ecc_double_any)
  );

  for (genvar s = 0; s < 2; s++) begin : g_slot_frame
    assign slot_frame[s] = ctx_o[s].frame;
  end

  sgr_ctrl_counts u_counts (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .snapshot_i          (stat_snapshot),
    .clear_i             (stat_clear),
    .live_beats_i        (mem_stat_beats_i),
    .live_bursts_i       (mem_stat_bursts_i),
    .live_active_i       (mem_stat_active_i),
    .beats_o             (stat_beats),
    .bursts_o            (stat_bursts),
    .active_o            (stat_active),
    .grant_i             (frame_grant_o),
    .grant_slot_i        (frame_slot_o),
    .slot_frame_i        (slot_frame),
    .repair_count_valid_i(repair_count_valid_i),
    .repair_count_i      (repair_count_i),
    .repair_bursts_o     (repair_bursts),
    .repair_zeroed_o     (repair_zeroed),
    .slot_runs_o         (slot_runs_o)
  );

  // FRAME PROFILE AND ENABLE
  // A frame request reaches the sequencer FRAME_REQ_LATENCY cycles after its
  // first frame-start beat, so the sequencer takes the committed profile and
  // CTRL.ENABLE from that many cycles back, and the checks deliver their
  // verdict on the profile and regions of that cycle. A commit, ENABLE or
  // region write in or after the beat's cycle then misses the frame, while
  // the readback shows it at once. The early grant decision takes the same
  // state one cycle sooner.
  profile_t [FRAME_REQ_LATENCY-1:0] history_q;
  profile_t [  FRAME_REQ_LATENCY:0] history;
  profile_t                         frame_committed;
  profile_t                         frame_committed_next;
  logic     [FRAME_REQ_LATENCY-1:0] enable_history_q;
  logic     [  FRAME_REQ_LATENCY:0] enable_history;
  logic                             frame_enable;
  logic                             frame_enable_next;

  assign history              = {history_q, committed};
  assign frame_committed      = history[FRAME_REQ_LATENCY];
  assign frame_committed_next = history[FRAME_REQ_LATENCY-1];
  assign enable_history       = {enable_history_q, enable};
  assign frame_enable         = enable_history[FRAME_REQ_LATENCY];
  assign frame_enable_next    = enable_history[FRAME_REQ_LATENCY-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q        <= '0;
      enable_history_q <= '0;
    end else begin
      history_q        <= history[FRAME_REQ_LATENCY-1:0];
      enable_history_q <= enable_history[FRAME_REQ_LATENCY-1:0];
    end
  end

  sgr_ctrl_check u_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .profile_i   (committed),
    .cube_base_i (cube_base),
    .cube_size_i (cube_size),
    .power_base_i(power_base),
    .power_size_i(power_size),
    .ring_base_i (ring_base_o),
    .ring_size_i (ring_size_o),
    .valid_next_o(config_valid_next),
    .valid_o     (config_valid)
  );

  sgr_ctrl_seq u_seq (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .enable_i          (frame_enable),
    .config_valid_i    (config_valid),
    .committed_i       (frame_committed),
    .cube_base_i       (cube_base),
    .power_base_i      (power_base),
    .frame_start_next_i(frame_start_next_i),
    .enable_next_i     (frame_enable_next),
    .valid_next_i      (config_valid_next),
    .frame_grant_next_o(frame_grant_next),
    .grant_ready_next_o(grant_ready_next),
    .frame_start_i     (frame_start_i),
    .frame_grant_o     (frame_grant_o),
    .frame_slot_o      (frame_slot_o),
    .frame_num_o       (frame_num_o),
    .frame_prof_o      (frame_prof_o),
    .refuse_o          (refuse),
    .refuse_reason_o   (refuse_reason),
    .frame_abort_i     (frame_abort_i),
    .frame_abort_slot_i(frame_abort_slot_i),
    .frame_end_i       (frame_end_i),
    .frame_end_slot_i  (frame_end_slot_i),
    .frame_end_sat_i   (frame_end_sat_i),
    .front_done_i      (front_done_i),
    .front_done_slot_i (front_done_slot_i),
    .abort_done_i      (abort_done_i),
    .abort_done_slot_i (abort_done_slot_i),
    .dop_frame_valid_o (dop_frame_valid_o),
    .dop_frame_ready_i (dop_frame_ready_i),
    .dop_frame_slot_o  (dop_frame_slot_o),
    .wm_valid_i        (wm_valid_i),
    .wm_slot_i         (wm_slot_i),
    .wm_count_i        (wm_count_i),
    .snap_done_i       (snap_done_i),
    .snap_done_slot_i  (snap_done_slot_i),
    .hdr_done_i        (hdr_done_i),
    .hdr_done_slot_i   (hdr_done_slot_i),
    .done_frame_o      (done_frame),
    .err_valid_i       (err_valid_i),
    .err_slot_i        (err_slot_i),
    .err_flags_i       (err_flags_i),
    .err_status_only_i (err_status_only_i),
    .slot_state_o      (slot_state),
    .ctx_o             (ctx_o),
    .slot_err_o        (slot_err_o),
    .slot_sat_o        (slot_sat_o),
    .dop_done_o        (dop_done_o),
    .wm_o              (wm_o)
  );

  sgr_ctrl_tables u_tables (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .slot_state_i      (slot_state),
    .ctx_i             (ctx_o),
    .request_next_i    (frame_start_next_i),
    .grant_ready_next_i(grant_ready_next),
    .next_prof_i       (frame_committed_next),
    .grant_i           (frame_grant_o),
    .grant_prof_i      (frame_prof_o),
    .apb_en_i          (table_en),
    .apb_write_i       (table_write),
    .apb_table_i       (table_id),
    .apb_bank_i        (table_bank),
    .apb_index_i       (table_index),
    .apb_wdata_i       (table_wdata),
    .apb_rdata_o       (table_rdata),
    .apb_locked_o      (table_locked),
    .rwin_rd_en_i      (rwin_rd_en_i),
    .rwin_bank_i       (rwin_bank_i),
    .rwin_addr_i       (rwin_addr_i),
    .rwin_data_o       (rwin_data_o),
    .dwin_rd_en_i      (dwin_rd_en_i),
    .dwin_bank_i       (dwin_bank_i),
    .dwin_addr_i       (dwin_addr_i),
    .dwin_data_o       (dwin_data_o),
    .cal_rd_en_i       (cal_rd_en_i),
    .cal_bank_i        (cal_bank_i),
    .cal_addr_i        (cal_addr_i),
    .cal_data_o        (cal_data_o),
    .map_rd_en_i       (map_rd_en_i),
    .map_bank_i        (map_bank_i),
    .map_addr_i        (map_addr_i),
    .map_data_o        (map_data_o)
  );

  // ASSERTIONS
  // The region check trails region writes by two cycles, which a grant must never see.
  logic [5*AXI_ADDR_W+3*32-1:0] regions;

  assign regions = {cube_base, cube_size, power_base, power_size, ring_base_o, ring_size_o};

  `SGR_ASSERT(regions_settled, frame_grant_o |-> $stable(regions) && $past($stable(regions)))
  `SGR_ASSERT(regions_held_while_enabled, enable |-> $stable(regions))
  `SGR_ASSERT(grant_foretold, frame_grant_o == $past(frame_grant_next))
  `SGR_ASSERT(frame_profile_delayed, frame_committed == $past(committed, FRAME_REQ_LATENCY))
  `SGR_ASSERT(frame_enable_delayed, frame_enable == $past(enable, FRAME_REQ_LATENCY))
  `SGR_ASSERT_INIT(request_latency_legal, FRAME_REQ_LATENCY == 2)  // depth of the region check
  `SGR_ASSERT_KNOWN(frame_grant_known, frame_grant_o)
  `SGR_ASSERT_KNOWN(irq_known, irq_o)

endmodule
