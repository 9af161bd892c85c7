// Sample ingress, chirp framer and chirp buffer.
`include "sgr_assert.svh"

module sgr_ingress
  import sgr_pkg::*;
(
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  // SAMPLE PORTS
  input  logic        [NUM_PORTS-1:0]                  s_axis_tvalid_i,
  output logic        [NUM_PORTS-1:0]                  s_axis_tready_o,
  input  logic        [NUM_PORTS-1:0][AXIS_DATA_W-1:0] s_axis_tdata_i,
  input  logic        [NUM_PORTS-1:0][AXIS_USER_W-1:0] s_axis_tuser_i,
  input  logic        [NUM_PORTS-1:0]                  s_axis_tlast_i,
  // FRAME START, ANSWERED IN THE SAME CYCLE
  output logic                                         frame_start_o,
  input  logic                                         frame_grant_i,
  input  logic                                         frame_slot_i,
  input  logic        [  FRAME_W-1:0]                  frame_num_i,
  // Only the range size, loops and chirp timeout are used here
  /* verilator lint_off UNUSEDSIGNAL */
  input  profile_t                                     frame_prof_i,
  /* verilator lint_on UNUSEDSIGNAL */
  // FRAME ABORT
  output logic                                         frame_abort_o,
  output logic                                         frame_abort_slot_o,
  output logic        [  FRAME_W-1:0]                  frame_abort_num_o,
  // FRAME RECEIVED, WITH ITS SATURATION COUNT
  output logic                                         frame_end_o,
  output logic                                         frame_end_slot_o,
  output logic        [         31:0]                  frame_end_sat_o,
  // CHANNEL-PAIR STREAM
  output logic                                         beat_valid_o,
  input  logic                                         beat_ready_i,
  output pair_beat_t                                   beat_o,
  // STATUS
  output logic        [   NUM_RX-1:0][           15:0] sat_count_o,
  output logic        [         31:0]                  dropped_beats_o,
  output logic        [         31:0]                  excess_chirps_o,
  // FRAME ERRORS AFTER A PORT'S LAST CHIRP
  output logic                                         err_valid_o,
  output logic                                         err_slot_o,
  output err_flags_t                                   err_flags_o,
  output logic                                         busy_o,
  // CHIRP BUFFER ECC
  input  ecc_inject_t                                  ecc_inject_i,
  output ecc_event_t                                   ecc_event_o
);

  localparam int unsigned WORD_W = AXIS_DATA_W;
  localparam int unsigned CH_PER_PORT = 4;
  localparam int unsigned SAT_W = 28;  // exact per-port count of one frame
  localparam int unsigned PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

  typedef logic signed [SUM_W-1:0] sum_t;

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
  logic request_active;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q   <= '0;
      b_valid_q   <= '0;
      b_request_q <= '0;
      c_valid_q   <= '0;
      c_request_q <= '0;
    end else begin
      a_valid_q   <= s_axis_tvalid_i & s_axis_tready_o;
      b_valid_q   <= a_valid_q;
      b_request_q <= a_request;
      c_valid_q   <= b_valid_q;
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
  assign s_axis_tready_o = {NUM_PORTS{rst_ni}};

  // FRAME REQUEST
  // A port asks for a frame on a frame-start beat unless another port has
  // already started a newer frame that this port has not entered yet.
  assign request_active  = |b_request_q;
  assign frame_start_o   = request_active;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_request
    logic behind;
    assign behind = behind_q[p] || (request_active && !b_request_q[p]);
    assign a_request[p] = a_valid_q[p] && a_user_q[p][TUSER_FRAME_BIT] && !behind;
  end

  // SEQUENCER ANSWER
  logic               grant_q;
  logic               grant_slot_q;
  logic [FRAME_W-1:0] grant_num_q;
  logic [NLOG2_W-1:0] grant_n_log2_q;
  logic [CHIRP_W-1:0] grant_last_chirp_q;
  logic [       15:0] grant_timeout_q;
  logic               answer_active;

  assign answer_active = |c_request_q;

  // Chirps per frame are L * NUM_TX = 12 * L, so the last index is 8L + 4L - 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= 1'b0;
      grant_slot_q <= 1'b0;
      grant_num_q <= '0;
      grant_n_log2_q <= '0;
      grant_last_chirp_q <= '0;
      grant_timeout_q <= '0;
    end else if (request_active) begin
      grant_q <= frame_grant_i;
      grant_slot_q <= frame_slot_i;
      grant_num_q <= frame_num_i;
      grant_n_log2_q <= frame_prof_i.n_log2;
      grant_last_chirp_q <= (CHIRP_W'(8) << frame_prof_i.l_log2) +
          (CHIRP_W'(4) << frame_prof_i.l_log2) - CHIRP_W'(1);
      grant_timeout_q <= frame_prof_i.chirp_timeout;
    end
  end

  // LATEST FRAME
  logic                 latest_granted_q;
  logic                 latest_slot_q;
  logic                 latest_half_q;
  logic                 request_half;
  logic [NUM_PORTS-1:0] port_half;

  always_comb begin
    request_half = 1'b0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (c_request_q[p]) begin
        request_half = port_half[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latest_granted_q <= 1'b0;
      latest_slot_q <= 1'b0;
      latest_half_q <= 1'b0;
    end else if (answer_active) begin
      latest_granted_q <= grant_q;
      latest_slot_q <= grant_slot_q;
      latest_half_q <= request_half;
    end
  end

  // FRAME RECORDS BY SLOT
  logic [1:0]                rec_valid_q;
  logic [1:0][  FRAME_W-1:0] rec_frame_q;
  logic [1:0][  NLOG2_W-1:0] rec_n_log2_q;
  logic [1:0][  CHIRP_W-1:0] rec_last_chirp_q;
  logic [1:0][         15:0] rec_timeout_q;
  logic [1:0][NUM_PORTS-1:0] rec_done_q;
  logic [1:0][  FRAME_W-1:0] rec_frame;
  logic [1:0][  NLOG2_W-1:0] rec_n_log2;
  logic [1:0][  CHIRP_W-1:0] rec_last_chirp;
  logic [1:0][         15:0] rec_timeout;
  logic [1:0]                rec_live;
  logic                      grant_now;

  assign grant_now = answer_active && grant_q;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      if (grant_now && grant_slot_q == 1'(s)) begin
        rec_frame[s] = grant_num_q;
        rec_n_log2[s] = grant_n_log2_q;
        rec_last_chirp[s] = grant_last_chirp_q;
        rec_timeout[s] = grant_timeout_q;
        rec_live[s] = 1'b1;
      end else begin
        rec_live[s] = rec_valid_q[s];
        rec_frame[s] = rec_frame_q[s];
        rec_n_log2[s] = rec_n_log2_q[s];
        rec_last_chirp[s] = rec_last_chirp_q[s];
        rec_timeout[s] = rec_timeout_q[s];
      end
    end
  end

  // PORT FRAMERS
  logic        [NUM_PORTS-1:0]              port_write;
  logic        [NUM_PORTS-1:0]              port_write_half;
  logic        [NUM_PORTS-1:0][RANGE_W-1:0] port_write_addr;
  logic        [NUM_PORTS-1:0]              port_open;
  logic        [NUM_PORTS-1:0]              port_open_half;
  chirp_desc_t [NUM_PORTS-1:0]              port_open_desc;
  logic        [NUM_PORTS-1:0]              port_close;
  logic        [NUM_PORTS-1:0]              port_close_half;
  logic        [NUM_PORTS-1:0][  RANGE_W:0] port_close_count;
  logic        [NUM_PORTS-1:0]              port_close_short;
  logic        [NUM_PORTS-1:0]              port_late;
  logic        [NUM_PORTS-1:0]              port_late_half;
  logic        [NUM_PORTS-1:0]              port_enter;
  logic        [NUM_PORTS-1:0]              port_done;
  logic        [NUM_PORTS-1:0]              port_done_slot;
  logic        [NUM_PORTS-1:0]              port_start_abort;
  logic        [NUM_PORTS-1:0]              port_overflow;
  logic        [NUM_PORTS-1:0]              port_overflow_slot;
  logic        [NUM_PORTS-1:0]              port_slot;
  logic        [NUM_PORTS-1:0]              port_stray;
  logic        [NUM_PORTS-1:0]              port_stray_done;
  logic        [NUM_PORTS-1:0]              port_excess;
  logic        [NUM_PORTS-1:0][        1:0] bank_free;
  logic        [NUM_PORTS-1:0][        1:0] bank_busy_q;
  logic        [          1:0]              abort_now;
  logic        [          1:0]              start_abort_now;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    sgr_ingress_port u_port (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .beat_valid_i    (c_valid_q[p]),
      .beat_frame_i    (c_user_q[p][TUSER_FRAME_BIT]),
      .beat_chirp_i    (c_user_q[p][TUSER_CHIRP_BIT]),
      .beat_tx_i       (c_user_q[p][TUSER_TX_LSB+:TX_W]),
      .beat_last_i     (c_last_q[p]),
      .enter_granted_i (c_request_q[p] ? grant_q : latest_granted_q),
      .enter_slot_i    (c_request_q[p] ? grant_slot_q : latest_slot_q),
      .enter_half_i    (c_request_q[p] ? request_half : latest_half_q),
      .rec_frame_i     (rec_frame),
      .rec_n_log2_i    (rec_n_log2),
      .rec_last_chirp_i(rec_last_chirp),
      .rec_timeout_i   (rec_timeout),
      .abort_i         (abort_now),
      .bank_free_i     (bank_free[p]),
      .bank_busy_i     (bank_busy_q[p]),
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
    if (request_active) begin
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

  // ABORTS
  // Frame-start aborts are kept apart because they free banks for the
  // overflow check of the same cycle.
  always_comb begin
    start_abort_now = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_start_abort[p]) begin
        start_abort_now[port_slot[p]] = 1'b1;
      end
    end
  end

  always_comb begin
    abort_now = start_abort_now;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_overflow[p]) begin
        abort_now[port_overflow_slot[p]] = 1'b1;
      end
    end
    abort_now = abort_now & rec_live;
  end

  logic [1:0] abort_pend_q, abort_pend_d;
  logic [        1:0][FRAME_W-1:0] abort_num_q;
  logic                            abort_out_q;
  logic                            abort_out_slot_q;
  logic [FRAME_W-1:0]              abort_out_num_q;
  logic                            abort_pick;

  assign abort_pick = !abort_pend_q[0];

  always_comb begin
    abort_pend_d = abort_pend_q | abort_now;
    if (abort_pend_q != '0) begin
      abort_pend_d[abort_pick] = abort_now[abort_pick];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_pend_q <= '0;
      abort_num_q <= '0;
      abort_out_q <= 1'b0;
      abort_out_slot_q <= 1'b0;
      abort_out_num_q <= '0;
    end else begin
      abort_pend_q <= abort_pend_d;
      for (int s = 0; s < 2; s++) begin
        if (abort_now[s]) begin
          abort_num_q[s] <= rec_frame[s];
        end
      end
      abort_out_q <= abort_pend_q != '0;
      abort_out_slot_q <= abort_pick;
      abort_out_num_q <= abort_num_q[abort_pick];
    end
  end

  assign frame_abort_o = abort_out_q;
  assign frame_abort_slot_o = abort_out_slot_q;
  assign frame_abort_num_o = abort_out_num_q;

  // RECORD UPDATE
  logic [1:0] end_now;

  always_comb begin
    end_now = '0;
    for (int s = 0; s < 2; s++) begin
      logic [NUM_PORTS-1:0] done_mask;
      done_mask = rec_done_q[s];
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_done[p] && port_done_slot[p] == 1'(s)) begin
          done_mask[p] = 1'b1;
        end
      end
      end_now[s] = rec_valid_q[s] && !abort_now[s] && done_mask == '1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= '0;
      rec_frame_q <= '0;
      rec_n_log2_q <= '0;
      rec_last_chirp_q <= '0;
      rec_timeout_q <= '0;
      rec_done_q <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        rec_frame_q[s] <= rec_frame[s];
        rec_n_log2_q[s] <= rec_n_log2[s];
        rec_last_chirp_q[s] <= rec_last_chirp[s];
        rec_timeout_q[s] <= rec_timeout[s];
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (port_done[p] && port_done_slot[p] == 1'(s)) begin
            rec_done_q[s][p] <= 1'b1;
          end
        end
        if (grant_now && grant_slot_q == 1'(s)) begin
          rec_valid_q[s] <= 1'b1;
          rec_done_q[s]  <= '0;
        end
        if (abort_now[s] || end_now[s]) begin
          rec_valid_q[s] <= 1'b0;
        end
      end
    end
  end

  // CHIRP BUFFER STATE
  // Each half holds one chirp. Its descriptor comes from the first port
  // that opens it, and the flags collect what every port saw.
  logic [1:0] tag_valid_q;
  chirp_desc_t [1:0] tag_desc_q;
  err_flags_t [1:0] tag_err_q;
  logic [NUM_PORTS-1:0][1:0] bank_closed_q;
  logic [NUM_PORTS-1:0][1:0][RANGE_W:0] bank_count_q;
  logic older_q;  // older half while both are in use
  logic [1:0] reading_q;
  logic [1:0] read_release;
  logic [1:0] abort_release;
  logic [1:0] start_release;
  logic [1:0] complete;

  logic [1:0] tag_valid_d;
  chirp_desc_t [1:0] tag_desc_d;
  err_flags_t [1:0] tag_err_d;
  logic [NUM_PORTS-1:0][1:0] bank_busy_d;
  logic [NUM_PORTS-1:0][1:0] bank_closed_d;
  logic [NUM_PORTS-1:0][1:0][RANGE_W:0] bank_count_d;
  logic older_d;
  logic open_h;
  logic head_double;  // uncorrectable word in the beat being handed on
  logic head_pop;
  logic head_half;
  logic head_last;

  // SATURATION DETECT
  logic [NUM_PORTS-1:0][CH_PER_PORT-1:0][1:0] sat_inc;  // one per saturated sample
  logic [NUM_PORTS-1:0] sat_any;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_sat
    for (genvar c = 0; c < CH_PER_PORT; c++) begin : g_ch
      cplx_t sample;
      logic  sat_i;
      logic  sat_q;
      assign sample = c_data_q[p][32*c+:32];
      assign sat_i = sample.i == 16'sh8000 || sample.i == 16'sh7fff;
      assign sat_q = sample.q == 16'sh8000 || sample.q == 16'sh7fff;
      assign sat_inc[p][c] = 2'(sat_i || sat_q);
    end
    assign sat_any[p] = port_write[p] && sat_inc[p] != '0;
  end

  // A half of an aborted frame is released at once unless it is being read
  for (genvar h = 0; h < 2; h++) begin : g_release
    assign start_release[h] = tag_valid_q[h] && !reading_q[h] &&
        start_abort_now[tag_desc_q[h].slot];
    assign abort_release[h] = tag_valid_q[h] && !reading_q[h] && abort_now[tag_desc_q[h].slot];
    logic [NUM_PORTS-1:0] closed;
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      assign closed[p] = bank_closed_q[p][h];
    end
    assign complete[h] = tag_valid_q[h] && closed == '1;
  end

  // Banks freed by a frame-start abort in this cycle can take the new frame's first chirp
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_free
    for (genvar h = 0; h < 2; h++) begin : g_half
      assign bank_free[p][h] = !bank_busy_q[p][h] || start_release[h];
    end
  end

  always_comb begin
    open_h = 1'b0;
    tag_valid_d = tag_valid_q;
    tag_desc_d = tag_desc_q;
    tag_err_d = tag_err_q;
    bank_busy_d = bank_busy_q;
    bank_closed_d = bank_closed_q;
    bank_count_d = bank_count_q;
    older_d = older_q;

    // Release
    for (int h = 0; h < 2; h++) begin
      if (read_release[h] || abort_release[h]) begin
        tag_valid_d[h] = 1'b0;
        tag_err_d[h]   = '0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          bank_busy_d[p][h]   = 1'b0;
          bank_closed_d[p][h] = 1'b0;
        end
      end
    end

    // Open, in port order so the lowest port names the chirp
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_open[p]) begin
        open_h = port_open_half[p];
        bank_busy_d[p][open_h] = 1'b1;
        bank_closed_d[p][open_h] = 1'b0;
        bank_count_d[p][open_h] = '0;
        if (!tag_valid_d[open_h]) begin
          tag_valid_d[open_h] = 1'b1;
          tag_desc_d[open_h]  = port_open_desc[p];
          tag_err_d[open_h]   = port_open_desc[p].err;
          if (tag_valid_d[!open_h]) begin
            older_d = !open_h;
          end
        end else begin
          tag_err_d[open_h] = tag_err_d[open_h] | port_open_desc[p].err;
          if (tag_desc_d[open_h].frame != port_open_desc[p].frame ||
              tag_desc_d[open_h].slot != port_open_desc[p].slot ||
              tag_desc_d[open_h].chirp != port_open_desc[p].chirp) begin
            tag_err_d[open_h].slot_error = 1'b1;
          end
        end
      end
    end

    // Close, late flags and saturation
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_close[p]) begin
        bank_closed_d[p][port_close_half[p]] = 1'b1;
        bank_count_d[p][port_close_half[p]]  = port_close_count[p];
        if (port_close_short[p]) begin
          tag_err_d[port_close_half[p]].chirp_short = 1'b1;
        end
      end
      if (port_late[p] && tag_valid_d[port_late_half[p]]) begin
        tag_err_d[port_late_half[p]].chirp_long = 1'b1;
      end
      if (sat_any[p]) begin
        tag_err_d[port_write_half[p]].adc_saturation = 1'b1;
      end
    end

    // Uncorrectable word, flagged on its own beat and every later one of the chirp
    if (head_pop && head_double && !head_last) begin
      tag_err_d[head_half].ecc_double = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
      tag_desc_q <= '0;
      tag_err_q <= '0;
      bank_busy_q <= '0;
      bank_closed_q <= '0;
      bank_count_q <= '0;
      older_q <= 1'b0;
    end else begin
      tag_valid_q <= tag_valid_d;
      tag_desc_q <= tag_desc_d;
      tag_err_q <= tag_err_d;
      bank_busy_q <= bank_busy_d;
      bank_closed_q <= bank_closed_d;
      bank_count_q <= bank_count_d;
      older_q <= older_d;
    end
  end

  // DC SUMS
  sum_t [1:0][NUM_RX-1:0] sum_i;
  sum_t [1:0][NUM_RX-1:0] sum_q;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_sum
    for (genvar c = 0; c < CH_PER_PORT; c++) begin : g_ch
      cplx_t sample;
      sum_t [1:0] sum_i_q;
      sum_t [1:0] sum_q_q;

      assign sample = c_data_q[p][32*c+:32];

      always_ff @(posedge clk_i) begin
        if (port_write[p]) begin
          if (port_open[p]) begin
            sum_i_q[port_write_half[p]] <= SUM_W'(sample.i);
            sum_q_q[port_write_half[p]] <= SUM_W'(sample.q);
          end else begin
            sum_i_q[port_write_half[p]] <= sum_i_q[port_write_half[p]] + SUM_W'(sample.i);
            sum_q_q[port_write_half[p]] <= sum_q_q[port_write_half[p]] + SUM_W'(sample.q);
          end
        end
      end

      for (genvar h = 0; h < 2; h++) begin : g_half
        assign sum_i[h][CH_PER_PORT*p+c] = sum_i_q[h];
        assign sum_q[h][CH_PER_PORT*p+c] = sum_q_q[h];
      end
    end
  end

  // READ OUT
  // A chirp is read pair by pair through the buffer's queue. The next
  // complete half may start while the tail of the previous one is still in
  // the queue.
  logic                rd_active_q;
  logic                rd_half_q;
  logic  [ PAIR_W-1:0] rd_pair_q;
  logic  [RANGE_W-1:0] rd_index_q;
  logic                rd_candidate;
  logic                rd_start;
  logic                rd_ready;
  logic                rd_issue;
  logic                rd_issue_last;
  logic                rd_zero;
  logic  [RANGE_W-1:0] rd_last_index;
  logic  [ PORT_W-1:0] rd_port;

  logic                head_valid;
  logic  [ PAIR_W-1:0] head_pair;
  logic  [RANGE_W-1:0] head_index;
  cplx_t [        1:0] head_sample;

  always_comb begin
    rd_candidate = tag_valid_q[1];
    if (tag_valid_q == 2'b11) begin
      rd_candidate = reading_q[older_q] ? !older_q : older_q;
    end
  end

  assign rd_start = !rd_active_q && complete[rd_candidate] && !reading_q[rd_candidate] &&
      !abort_release[rd_candidate];
  assign rd_last_index = RANGE_W'((32'd1 << tag_desc_q[rd_half_q].n_log2) - 1);
  assign rd_issue = rd_active_q && rd_ready;
  assign rd_issue_last = rd_pair_q == PAIR_W'(NUM_PAIRS - 1) && rd_index_q == rd_last_index;

  // Pair j is in port j / 2
  if (NUM_PORTS > 1) begin : g_pair_port
    assign rd_port = rd_pair_q[PAIR_W-1:1];
  end else begin : g_one_port
    assign rd_port = '0;
  end

  // Samples past a port's count, and every sample of a slot error, are zero and not read
  assign rd_zero = tag_err_q[rd_half_q].slot_error ||
      (RANGE_W + 1)'(rd_index_q) >= bank_count_q[rd_port][rd_half_q];

  assign head_pop = head_valid && beat_ready_i;

  for (genvar h = 0; h < 2; h++) begin : g_read_release
    assign read_release[h] = head_pop && head_last && head_half == 1'(h);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q <= 1'b0;
      rd_half_q   <= 1'b0;
      rd_pair_q   <= '0;
      rd_index_q  <= '0;
      reading_q   <= '0;
    end else begin
      if (rd_start) begin
        rd_active_q <= 1'b1;
        rd_half_q <= rd_candidate;
        rd_pair_q <= '0;
        rd_index_q <= '0;
        reading_q[rd_candidate] <= 1'b1;
      end else if (rd_issue) begin
        if (rd_index_q == rd_last_index) begin
          rd_index_q <= '0;
          rd_pair_q  <= rd_pair_q + 1'b1;
          if (rd_issue_last) begin
            rd_active_q <= 1'b0;
          end
        end else begin
          rd_index_q <= rd_index_q + 1'b1;
        end
      end
      for (int h = 0; h < 2; h++) begin
        if (read_release[h]) begin
          reading_q[h] <= 1'b0;
        end
      end
    end
  end

  // CHIRP BUFFER
  sgr_ingress_buffer u_buffer (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .write_i      (port_write),
    .write_half_i (port_write_half),
    .write_addr_i (port_write_addr),
    .write_data_i (c_data_q),
    .read_ready_o (rd_ready),
    .read_i       (rd_issue),
    .read_half_i  (rd_half_q),
    .read_pair_i  (rd_pair_q),
    .read_index_i (rd_index_q),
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

  // OUTPUT BEAT
  always_comb begin
    beat_o = '0;
    beat_o.desc = tag_desc_q[head_half];
    beat_o.desc.err = tag_err_q[head_half];
    beat_o.desc.err.ecc_double = tag_err_q[head_half].ecc_double || head_double;
    beat_o.pair = head_pair;
    beat_o.index = head_index;
    beat_o.last = head_last;
    beat_o.sample = head_sample;
    for (int k = 0; k < 2; k++) begin
      logic [RX_W-1:0] x;
      x = RX_W'(2 * head_pair + PAIR_W'(k));
      if (!tag_err_q[head_half].slot_error) begin
        beat_o.sum_i[k] = sum_i[head_half][x];
        beat_o.sum_q[k] = sum_q[head_half][x];
      end
    end
  end

  assign beat_valid_o = head_valid;

  // SATURATION COUNTS
  logic [NUM_PORTS-1:0][CH_PER_PORT-1:0][15:0] ch_count_q;
  logic [NUM_PORTS-1:0][CH_PER_PORT-1:0][15:0] ch_final_q;
  logic [NUM_PORTS-1:0][      SAT_W-1:0]       port_total_q;
  logic [NUM_PORTS-1:0][      SAT_W-1:0]       port_final_q;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_count
    logic [SAT_W-1:0] beat_total;
    logic [SAT_W-1:0] total_next;

    always_comb begin
      beat_total = '0;
      for (int c = 0; c < CH_PER_PORT; c++) begin
        beat_total = beat_total + SAT_W'(sat_inc[p][c]);
      end
    end

    assign total_next = port_total_q[p] + (port_write[p] ? beat_total : '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ch_count_q[p]   <= '0;
        ch_final_q[p]   <= '0;
        port_total_q[p] <= '0;
        port_final_q[p] <= '0;
      end else begin
        for (int c = 0; c < CH_PER_PORT; c++) begin
          logic [16:0] count_next;
          count_next = 17'(ch_count_q[p][c]) + 17'(port_write[p] ? sat_inc[p][c] : 2'd0);
          if (port_done[p]) begin
            if (port_enter[p]) begin
              ch_final_q[p][c] <= ch_count_q[p][c];
            end else begin
              ch_final_q[p][c] <= count_next[16] ? 16'hffff : count_next[15:0];
            end
          end
          if (port_enter[p]) begin
            ch_count_q[p][c] <= port_write[p] ? 16'(sat_inc[p][c]) : '0;
          end else begin
            ch_count_q[p][c] <= count_next[16] ? 16'hffff : count_next[15:0];
          end
        end
        if (port_done[p]) begin
          port_final_q[p] <= port_enter[p] ? port_total_q[p] : total_next;
        end
        if (port_enter[p]) begin
          port_total_q[p] <= port_write[p] ? beat_total : '0;
        end else begin
          port_total_q[p] <= total_next;
        end
      end
    end
  end

  // FRAME END
  // The end is reported two cycles after the last port closes, once the
  // final counts of that port are in their registers.
  logic        end_stage_q;
  logic        end_slot_q;
  logic        end_out_q;
  logic        end_out_slot_q;
  logic [31:0] end_out_sat_q;
  logic [31:0] end_sum;

  always_comb begin
    end_sum = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      end_sum = end_sum + 32'(port_final_q[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_stage_q <= 1'b0;
      end_slot_q <= 1'b0;
      end_out_q <= 1'b0;
      end_out_slot_q <= 1'b0;
      end_out_sat_q <= '0;
      sat_count_o <= '0;
    end else begin
      end_stage_q <= end_now != '0;
      end_slot_q  <= end_now[1];
      end_out_q   <= end_stage_q;
      if (end_stage_q) begin
        end_out_slot_q <= end_slot_q;
        end_out_sat_q <= end_sum;
        sat_count_o <= ch_final_q;
      end
    end
  end

  assign frame_end_o = end_out_q;
  assign frame_end_slot_o = end_out_slot_q;
  assign frame_end_sat_o = end_out_sat_q;

  assign busy_o = rec_valid_q != '0 || tag_valid_q != '0;

  // CHECKS
  `SGR_ASSERT(beat_stable, beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(beat_o.sample)
                           && $stable(beat_o.index) && $stable(beat_o.pair))
  `SGR_ASSERT(one_end_per_cycle, end_now != 2'b11)
  `SGR_ASSERT(end_not_overlapping, end_now != '0 |-> !end_stage_q)
  `SGR_ASSERT(grant_into_free_record, grant_now |-> !rec_valid_q[grant_slot_q])
  `SGR_ASSERT(read_only_complete_half, rd_start |-> complete[rd_candidate])
  `SGR_ASSERT(read_half_in_use, rd_active_q |-> tag_valid_q[rd_half_q] && reading_q[rd_half_q])
  `SGR_ASSERT_KNOWN(beat_valid_known, beat_valid_o)
  `SGR_ASSERT_KNOWN(frame_start_known, frame_start_o)
  `SGR_ASSERT(release_read_half, (read_release & ~reading_q) == '0)
  `SGR_ASSERT(abort_not_reading, (abort_release & reading_q) == '0)
  `SGR_COVER(overflow_seen, port_overflow != '0)
  `SGR_COVER(start_abort_seen, start_abort_now != '0)

  // DROPPED BEATS, EXCESS CHIRPS AND THEIR FRAME FLAGS
  // Flags after a port's last chirp go to the frame through control, one slot per cycle.
  logic [31:0] dropped_beats_q;
  logic [31:0] excess_chirps_q;
  logic [1:0] late_long_d, late_long_q;
  logic [1:0] late_excess_d, late_excess_q;
  logic err_pick;

  always_comb begin
    late_long_d   = late_long_q;
    late_excess_d = late_excess_q;
    err_pick      = late_long_q[0] || late_excess_q[0] ? 1'b0 : 1'b1;
    if (late_long_q[err_pick] || late_excess_q[err_pick]) begin
      late_long_d[err_pick]   = 1'b0;
      late_excess_d[err_pick] = 1'b0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_stray_done[p]) begin
        late_long_d[port_slot[p]] = 1'b1;
      end
      if (port_excess[p]) begin
        late_excess_d[port_slot[p]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_beats_q <= '0;
      excess_chirps_q <= '0;
      late_long_q     <= '0;
      late_excess_q   <= '0;
    end else begin
      dropped_beats_q <= dropped_beats_q + 32'($countones(port_stray));
      excess_chirps_q <= excess_chirps_q + 32'($countones(port_excess));
      late_long_q     <= late_long_d;
      late_excess_q   <= late_excess_d;
    end
  end

  always_comb begin
    err_flags_o               = '0;
    err_flags_o.chirp_long    = late_long_q[err_pick];
    err_flags_o.excess_chirps = late_excess_q[err_pick];
  end

  assign err_valid_o     = late_long_q[err_pick] || late_excess_q[err_pick];
  assign err_slot_o      = err_pick;
  assign dropped_beats_o = dropped_beats_q;
  assign excess_chirps_o = excess_chirps_q;

endmodule
