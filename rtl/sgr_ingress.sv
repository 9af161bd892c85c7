// Sample ingress, chirp framer and chirp buffer.
`include "sgr_assert.svh"

module sgr_ingress
  import sgr_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  // SAMPLE PORTS
  input logic [NUM_PORTS-1:0] s_axis_tvalid_i,
  output logic [NUM_PORTS-1:0] s_axis_tready_o,
  input logic [NUM_PORTS-1:0][AXIS_DATA_W-1:0] s_axis_tdata_i,
  input logic [NUM_PORTS-1:0][AXIS_USER_W-1:0] s_axis_tuser_i,
  input logic [NUM_PORTS-1:0] s_axis_tlast_i,
  // FRAME START, ANSWERED IN THE SAME CYCLE
  output logic frame_start_next_o,  // frame_start_o of the next cycle
  output logic frame_start_o,
  input logic frame_grant_i,
  input logic frame_slot_i,
  input logic [FRAME_W-1:0] frame_num_i,
  input profile_t frame_prof_i,
  // FRAME ABORT
  output logic frame_abort_o,
  output logic frame_abort_slot_o,
  output logic [FRAME_W-1:0] frame_abort_num_o,
  output abort_reason_t frame_abort_reason_o,
  output err_flags_t frame_abort_flags_o,  // stream flags of the frame
  // FRAME RECEIVED, WITH ITS SATURATION COUNT
  output logic frame_end_o,
  output logic frame_end_slot_o,
  output logic [31:0] frame_end_sat_o,
  // CHANNEL-PAIR STREAM
  output logic beat_valid_o,
  input logic beat_ready_i,
  output pair_beat_t beat_o,
  // STATUS
  output logic [NUM_RX-1:0][15:0] sat_count_o,
  output logic [31:0] dropped_beats_o,
  output logic [31:0] excess_chirps_o,
  // FRAME ERRORS AFTER A PORT'S LAST CHIRP
  output logic err_valid_o,
  output logic err_slot_o,
  output err_flags_t err_flags_o,
  output logic err_status_only_o,  // for ERR_STATUS only, the frame has lost its slot
  output logic busy_o,
  // CHIRP BUFFER ECC
  input ecc_inject_t ecc_inject_i,
  output ecc_event_t ecc_event_o
);

  localparam int unsigned WORD_W = AXIS_DATA_W;
  localparam int unsigned CH_PER_PORT = 4;

  // INPUT REGISTERS
  // Stage A holds the raw beat and decides on a frame request. Stage B is the
  // cycle in which the request is on frame_start_o, and the sequencer's
  // combinational answer is registered with the beat into stage C, where the
  // framers run. The answer port thus never reaches a framer decision.
  logic [NUM_PORTS-1:0]                  a_valid_q;
  logic [NUM_PORTS-1:0][     WORD_W-1:0] a_data_q;
  logic [NUM_PORTS-1:0][AXIS_USER_W-1:0] a_user_q;
  logic [NUM_PORTS-1:0]                  a_last_q;
  logic [NUM_PORTS-1:0]                  b_valid_q;
  logic [NUM_PORTS-1:0][     WORD_W-1:0] b_data_q;
  logic [NUM_PORTS-1:0][AXIS_USER_W-1:0] b_user_q;
  logic [NUM_PORTS-1:0]                  b_last_q;
  logic [NUM_PORTS-1:0]                  b_request_q;  // port asked for the frame now requested
  logic [NUM_PORTS-1:0]                  c_valid_q;
  logic [NUM_PORTS-1:0][     WORD_W-1:0] c_data_q;
  logic [NUM_PORTS-1:0][AXIS_USER_W-1:0] c_user_q;
  logic [NUM_PORTS-1:0]                  c_last_q;
  logic [NUM_PORTS-1:0]                  c_request_q;

  logic [NUM_PORTS-1:0]                  a_request;
  logic [NUM_PORTS-1:0] behind_q, behind_d;  // port has not yet entered the latest frame
  logic request_active_q;  // OR of b_request_q, a flop of its own so frame_start_o is registered

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= '0;
      b_valid_q <= '0;
      b_request_q <= '0;
      request_active_q <= 1'b0;
      c_valid_q <= '0;
      c_request_q <= '0;
    end else begin
      a_valid_q <= s_axis_tvalid_i & s_axis_tready_o;
      b_valid_q <= a_valid_q;
      b_request_q <= a_request;
      request_active_q <= |a_request;
      c_valid_q <= b_valid_q;
      c_request_q <= b_request_q;
    end
  end

  always_ff @(posedge clk_i) begin
    a_data_q <= s_axis_tdata_i;
    a_user_q <= s_axis_tuser_i;
    a_last_q <= s_axis_tlast_i;
    b_data_q <= a_data_q;
    b_user_q <= a_user_q;
    b_last_q <= a_last_q;
    c_data_q <= b_data_q;
    c_user_q <= b_user_q;
    c_last_q <= b_last_q;
  end

  // The reset comes from the synchronizer flops, so TREADY is a registered signal
  assign s_axis_tready_o    = {NUM_PORTS{rst_ni}};

  // FRAME REQUEST
  // A port asks for a frame on a frame-start beat unless another port has
  // already started a newer frame that this port has not entered yet.
  assign frame_start_o      = request_active_q;
  assign frame_start_next_o = |a_request;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_request
    logic behind;
    assign behind = behind_q[p] || (request_active_q && !b_request_q[p]);
    assign a_request[p] = a_valid_q[p] && a_user_q[p][TUSER_FRAME_BIT] && !behind;
  end

  // FRAME RECORDS, ABORTS AND FRAME END
  logic [NUM_PORTS-1:0] enter_granted;
  logic [NUM_PORTS-1:0] enter_slot;
  logic [NUM_PORTS-1:0] enter_half;
  logic [1:0][FRAME_W-1:0] rec_frame;
  logic [1:0][NLOG2_W-1:0] rec_n_log2;
  logic [1:0][CHIRP_W-1:0] rec_last_chirp;
  logic [1:0] rec_ddm;
  logic [1:0][15:0] rec_timeout;
  logic rec_busy;
  logic [1:0] abort_now;
  logic [1:0] start_abort_now;

  // PORT FRAMERS
  logic [NUM_PORTS-1:0] port_write;
  logic [NUM_PORTS-1:0] port_write_half;
  logic [NUM_PORTS-1:0][RANGE_W-1:0] port_write_addr;
  logic [NUM_PORTS-1:0] port_open;
  logic [NUM_PORTS-1:0] port_open_half;
  chirp_desc_t [NUM_PORTS-1:0] port_open_desc;
  logic [NUM_PORTS-1:0] port_close;
  logic [NUM_PORTS-1:0] port_close_half;
  logic [NUM_PORTS-1:0][RANGE_W:0] port_close_count;
  logic [NUM_PORTS-1:0] port_close_short;
  logic [NUM_PORTS-1:0] port_late;
  logic [NUM_PORTS-1:0] port_late_half;
  logic [NUM_PORTS-1:0] port_enter;
  logic [NUM_PORTS-1:0] port_done;
  logic [NUM_PORTS-1:0] port_done_slot;
  logic [NUM_PORTS-1:0] port_start_abort;
  logic [NUM_PORTS-1:0] port_overflow;
  logic [NUM_PORTS-1:0] port_overflow_slot;
  logic [NUM_PORTS-1:0] port_slot;
  logic [NUM_PORTS-1:0] port_gone;  // still with a frame whose slot was granted again
  logic [NUM_PORTS-1:0] port_half;
  logic [NUM_PORTS-1:0] port_stray;
  logic [NUM_PORTS-1:0] port_stray_done;
  logic [NUM_PORTS-1:0] port_excess;

  // CHIRP BUFFER
  logic [NUM_PORTS-1:0][1:0] bank_free;
  logic [NUM_PORTS-1:0][1:0] bank_busy;
  logic [NUM_PORTS-1:0][1:0][RANGE_W:0] bank_count;
  logic [1:0] tag_valid;
  chirp_desc_t [1:0] tag_desc;
  err_flags_t [1:0] tag_err;
  logic older;
  logic [1:0] complete;
  logic [1:0] abort_release;
  err_flags_t [1:0] slot_raised;
  logic [1:0] reading;
  logic [1:0] read_release;
  logic [NUM_PORTS-1:0][CH_PER_PORT-1:0][1:0] sat_inc;
  logic [1:0][NUM_RX-1:0][SUM_W-1:0] sum_i;
  logic [1:0][NUM_RX-1:0][SUM_W-1:0] sum_q;
  logic rd_ready;
  logic rd_issue;
  logic rd_half;
  logic [PAIR_W-1:0] rd_pair;
  logic [RANGE_W-1:0] rd_index;
  logic rd_issue_last;
  logic rd_zero;
  logic head_valid;
  logic head_pop;
  logic head_half;
  logic [PAIR_W-1:0] head_pair;
  logic [RANGE_W-1:0] head_index;
  logic head_last;
  cplx_t [1:0] head_sample;
  logic head_double;  // uncorrectable word in the beat being handed on

  sgr_ingress_frame u_frame (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .request_i           (b_request_q),
    .answer_i            (c_request_q),
    .frame_grant_i       (frame_grant_i),
    .frame_slot_i        (frame_slot_i),
    .frame_num_i         (frame_num_i),
    .frame_prof_i        (frame_prof_i),
    .enter_granted_o     (enter_granted),
    .enter_slot_o        (enter_slot),
    .enter_half_o        (enter_half),
    .rec_frame_o         (rec_frame),
    .rec_n_log2_o        (rec_n_log2),
    .rec_last_chirp_o    (rec_last_chirp),
    .rec_ddm_o           (rec_ddm),
    .rec_timeout_o       (rec_timeout),
    .rec_busy_o          (rec_busy),
    .port_write_i        (port_write),
    .port_enter_i        (port_enter),
    .port_done_i         (port_done),
    .port_done_slot_i    (port_done_slot),
    .port_start_abort_i  (port_start_abort),
    .port_overflow_i     (port_overflow),
    .port_overflow_slot_i(port_overflow_slot),
    .port_stray_i        (port_stray),
    .port_stray_done_i   (port_stray_done),
    .port_excess_i       (port_excess),
    .port_slot_i         (port_slot),
    .port_half_i         (port_half),
    .sat_inc_i           (sat_inc),
    .slot_raised_i       (slot_raised),
    .abort_o             (abort_now),
    .start_abort_o       (start_abort_now),
    .frame_abort_o       (frame_abort_o),
    .frame_abort_slot_o  (frame_abort_slot_o),
    .frame_abort_num_o   (frame_abort_num_o),
    .frame_abort_reason_o(frame_abort_reason_o),
    .frame_abort_flags_o (frame_abort_flags_o),
    .frame_end_o         (frame_end_o),
    .frame_end_slot_o    (frame_end_slot_o),
    .frame_end_sat_o     (frame_end_sat_o),
    .sat_count_o         (sat_count_o),
    .dropped_beats_o     (dropped_beats_o),
    .excess_chirps_o     (excess_chirps_o),
    .err_valid_o         (err_valid_o),
    .err_slot_o          (err_slot_o),
    .err_flags_o         (err_flags_o),
    .err_status_only_o   (err_status_only_o),
    .port_gone_o         (port_gone)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    sgr_ingress_port u_port (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .beat_valid_i    (c_valid_q[p]),
      .beat_frame_i    (c_user_q[p][TUSER_FRAME_BIT]),
      .beat_chirp_i    (c_user_q[p][TUSER_CHIRP_BIT]),
      .beat_tx_i       (c_user_q[p][TUSER_TX_LSB+:TX_W]),
      .beat_last_i     (c_last_q[p]),
      .enter_granted_i (enter_granted[p]),
      .enter_slot_i    (enter_slot[p]),
      .enter_half_i    (enter_half[p]),
      .rec_frame_i     (rec_frame),
      .rec_n_log2_i    (rec_n_log2),
      .rec_last_chirp_i(rec_last_chirp),
      .rec_ddm_i       (rec_ddm),
      .rec_timeout_i   (rec_timeout),
      .abort_i         (abort_now),
      .gone_i          (port_gone[p]),
      .bank_free_i     (bank_free[p]),
      .bank_busy_i     (bank_busy[p]),
      .write_o         (port_write[p]),
      .write_half_o    (port_write_half[p]),
      .write_addr_o    (port_write_addr[p]),
      .open_o          (port_open[p]),
      .open_half_o     (port_open_half[p]),
      .open_desc_o     (port_open_desc[p]),
      .close_o         (port_close[p]),
      .close_half_o    (port_close_half[p]),
      .close_count_o   (port_close_count[p]),
      .close_short_o   (port_close_short[p]),
      .late_o          (port_late[p]),
      .late_half_o     (port_late_half[p]),
      .enter_o         (port_enter[p]),
      .done_o          (port_done[p]),
      .done_slot_o     (port_done_slot[p]),
      .start_abort_o   (port_start_abort[p]),
      .overflow_o      (port_overflow[p]),
      .overflow_slot_o (port_overflow_slot[p]),
      .stray_o         (port_stray[p]),
      .stray_done_o    (port_stray_done[p]),
      .excess_o        (port_excess[p]),
      .slot_o          (port_slot[p]),
      .half_o          (port_half[p])
    );
  end

  // A port enters on its frame-start beat in stage B, before its framer sees it
  always_comb begin
    behind_d = behind_q;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (b_valid_q[p] && b_user_q[p][TUSER_FRAME_BIT]) begin
        behind_d[p] = 1'b0;
      end
    end
    if (request_active_q) begin
      behind_d = ~b_request_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      behind_q <= '0;
    end else begin
      behind_q <= behind_d;
    end
  end

  // CHIRP BUFFER
  sgr_ingress_write u_write (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .data_i            (c_data_q),
    .port_write_i      (port_write),
    .port_write_half_i (port_write_half),
    .port_open_i       (port_open),
    .port_open_half_i  (port_open_half),
    .port_open_desc_i  (port_open_desc),
    .port_close_i      (port_close),
    .port_close_half_i (port_close_half),
    .port_close_count_i(port_close_count),
    .port_close_short_i(port_close_short),
    .port_late_i       (port_late),
    .port_late_half_i  (port_late_half),
    .abort_i           (abort_now),
    .start_abort_i     (start_abort_now),
    .reading_i         (reading),
    .read_release_i    (read_release),
    .head_pop_i        (head_pop),
    .head_half_i       (head_half),
    .head_last_i       (head_last),
    .head_double_i     (head_double),
    .tag_valid_o       (tag_valid),
    .tag_desc_o        (tag_desc),
    .tag_err_o         (tag_err),
    .bank_count_o      (bank_count),
    .older_o           (older),
    .complete_o        (complete),
    .abort_release_o   (abort_release),
    .slot_raised_o     (slot_raised),
    .bank_free_o       (bank_free),
    .bank_busy_o       (bank_busy),
    .sat_inc_o         (sat_inc),
    .sum_i_o           (sum_i),
    .sum_q_o           (sum_q)
  );

  sgr_ingress_buffer u_buffer (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .write_i      (port_write),
    .write_half_i (port_write_half),
    .write_addr_i (port_write_addr),
    .write_data_i (c_data_q),
    .read_ready_o (rd_ready),
    .read_i       (rd_issue),
    .read_half_i  (rd_half),
    .read_pair_i  (rd_pair),
    .read_index_i (rd_index),
    .read_last_i  (rd_issue_last),
    .read_zero_i  (rd_zero),
    .head_valid_o (head_valid),
    .head_pop_i   (beat_ready_i),
    .head_half_o  (head_half),
    .head_pair_o  (head_pair),
    .head_index_o (head_index),
    .head_last_o  (head_last),
    .head_sample_o(head_sample),
    .head_double_o(head_double),
    .ecc_inject_i (ecc_inject_i),
    .ecc_event_o  (ecc_event_o)
  );

  sgr_ingress_read u_read (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .tag_valid_i    (tag_valid),
    .tag_desc_i     (tag_desc),
    .tag_err_i      (tag_err),
    .bank_count_i   (bank_count),
    .older_i        (older),
    .complete_i     (complete),
    .abort_release_i(abort_release),
    .sum_i_i        (sum_i),
    .sum_q_i        (sum_q),
    .reading_o      (reading),
    .read_release_o (read_release),
    .read_ready_i   (rd_ready),
    .read_o         (rd_issue),
    .read_half_o    (rd_half),
    .read_pair_o    (rd_pair),
    .read_index_o   (rd_index),
    .read_last_o    (rd_issue_last),
    .read_zero_o    (rd_zero),
    .head_valid_i   (head_valid),
    .head_half_i    (head_half),
    .head_pair_i    (head_pair),
    .head_index_i   (head_index),
    .head_last_i    (head_last),
    .head_sample_i  (head_sample),
    .head_double_i  (head_double),
    .head_pop_o     (head_pop),
    .beat_valid_o   (beat_valid_o),
    .beat_ready_i   (beat_ready_i),
    .beat_o         (beat_o)
  );

  assign busy_o = rec_busy || tag_valid != '0;

  // CHECKS
  // The control unit takes the frame's profile from FRAME_REQ_LATENCY cycles
  // before the request, so stages A and B must add up to exactly that.
  logic [NUM_PORTS-1:0] start_accepted;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_start_accepted
    assign start_accepted[p] = s_axis_tvalid_i[p] && s_axis_tready_o[p]
                            && s_axis_tuser_i[p][TUSER_FRAME_BIT];
  end

  `SGR_ASSERT(request_latency, (b_request_q & ~$past(start_accepted, FRAME_REQ_LATENCY)) == '0)
  `SGR_ASSERT(request_active_is_or, request_active_q == |b_request_q)
  `SGR_ASSERT(request_foretold, frame_start_o == $past(frame_start_next_o))
  `SGR_ASSERT_KNOWN(frame_start_next_known, frame_start_next_o)
  `SGR_ASSERT_KNOWN(frame_start_known, frame_start_o)

endmodule
