module fv_ctrl_seq
  import sgr_pkg::*;
(
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic                   enable_i,
  input logic                   config_valid_i,
  input profile_t               committed_i,
  input addr_t      [      1:0] cube_base_i,
  input addr_t      [      1:0] power_base_i,
  input logic                   frame_start_next_i,
  input logic                   enable_next_i,
  input logic                   valid_next_i,
  input logic                   frame_start_i,
  input logic                   frame_abort_i,
  input logic                   frame_abort_slot_i,
  input logic                   frame_end_i,
  input logic                   frame_end_slot_i,
  input logic       [     31:0] frame_end_sat_i,
  input logic                   front_done_i,
  input logic                   front_done_slot_i,
  input logic                   abort_done_i,
  input logic                   abort_done_slot_i,
  input logic                   dop_frame_ready_i,
  input logic                   wm_valid_i,
  input logic                   wm_slot_i,
  input logic       [RANGE_W:0] wm_count_i,
  input logic                   snap_done_i,
  input logic                   snap_done_slot_i,
  input logic                   hdr_done_i,
  input logic                   hdr_done_slot_i,
  input logic       [      2:0] err_valid_i,
  input logic       [      2:0] err_slot_i,
  input err_flags_t [      2:0] err_flags_i,
  input logic       [      2:0] err_status_only_i
);

  logic                                 frame_grant_next;
  logic                                 frame_grant;
  logic                                 frame_slot;
  logic        [FRAME_W-1:0]            frame_num;
  profile_t                             frame_prof;
  logic                                 refuse;
  logic        [        2:0]            refuse_reason;
  logic                                 dop_frame_valid;
  logic                                 dop_frame_slot;
  logic        [FRAME_W-1:0]            done_frame;
  slot_state_e [        1:0]            slot_state;
  frame_ctx_t  [        1:0]            ctx;
  err_flags_t  [        1:0]            slot_err;
  logic        [        1:0][     31:0] slot_sat;
  logic        [        1:0]            dop_done;
  logic        [        1:0][RANGE_W:0] wm;

  sgr_ctrl_seq u_dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .enable_i          (enable_i),
    .config_valid_i    (config_valid_i),
    .committed_i       (committed_i),
    .cube_base_i       (cube_base_i),
    .power_base_i      (power_base_i),
    .frame_start_next_i(frame_start_next_i),
    .enable_next_i     (enable_next_i),
    .valid_next_i      (valid_next_i),
    .frame_grant_next_o(frame_grant_next),
    .frame_start_i     (frame_start_i),
    .frame_grant_o     (frame_grant),
    .frame_slot_o      (frame_slot),
    .frame_num_o       (frame_num),
    .frame_prof_o      (frame_prof),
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
    .dop_frame_valid_o (dop_frame_valid),
    .dop_frame_ready_i (dop_frame_ready_i),
    .dop_frame_slot_o  (dop_frame_slot),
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
    .ctx_o             (ctx),
    .slot_err_o        (slot_err),
    .slot_sat_o        (slot_sat),
    .dop_done_o        (dop_done),
    .wm_o              (wm)
  );

  // REFERENCE SLOT RECORD
  logic [1:0] aborted_q;
  logic [1:0] taken_q;  // taken by the Doppler engine
  logic [1:0] snap_q;
  logic [1:0] hdr_q;
  logic [1:0][RANGE_W:0] wm_q;
  logic [1:0][NLOG2_W-1:0] n_log2_q;
  logic [1:0] complete;
  logic [1:0] younger_q;  // granted while the other slot held a frame
  logic taken;
  logic past_valid_q = 1'b0;

  assign taken = dop_frame_valid && dop_frame_ready_i;

  for (genvar s = 0; s < 2; s++) begin : g_complete
    assign complete[s] = wm_q[s] == ((RANGE_W + 1)'(1) << n_log2_q[s]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_q <= '0;
      taken_q <= '0;
      snap_q <= '0;
      hdr_q <= '0;
      wm_q <= '0;
      n_log2_q <= '0;
      younger_q <= '0;
    end else begin
      if (frame_abort_i) begin
        aborted_q[frame_abort_slot_i] <= 1'b1;
      end
      if (taken) begin
        taken_q[dop_frame_slot] <= 1'b1;
      end
      if (snap_done_i) begin
        snap_q[snap_done_slot_i] <= 1'b1;
      end
      if (hdr_done_i) begin
        hdr_q[hdr_done_slot_i] <= 1'b1;
      end
      if (wm_valid_i) begin
        wm_q[wm_slot_i] <= wm_count_i;
      end
      if (frame_grant) begin
        aborted_q[frame_slot] <= 1'b0;
        taken_q[frame_slot] <= 1'b0;
        snap_q[frame_slot] <= 1'b0;
        hdr_q[frame_slot] <= 1'b0;
        wm_q[frame_slot] <= '0;
        n_log2_q[frame_slot] <= committed_i.n_log2;
        younger_q[frame_slot] <= slot_state[!frame_slot] != SLOT_FREE;
        younger_q[!frame_slot] <= 1'b0;
      end
    end
  end

  // PREVIOUS CYCLE
  slot_state_e [1:0] state_prev_q;
  logic [1:0] front_done_prev_q;
  logic [1:0] abort_done_prev_q;
  logic [1:0] aborted_prev_q;
  logic [1:0] back_ready_prev_q;  // all back-end completions seen

  always_ff @(posedge clk_i) begin
    past_valid_q   <= 1'b1;
    state_prev_q   <= slot_state;
    aborted_prev_q <= aborted_q;
    for (int s = 0; s < 2; s++) begin
      front_done_prev_q[s] <= front_done_i && front_done_slot_i == s[0];
      abort_done_prev_q[s] <= abort_done_i && abort_done_slot_i == s[0];
      back_ready_prev_q[s] <= complete[s] && snap_q[s] && hdr_q[s] && taken_q[s];
    end
  end

  // SLOTS AS AT THE BEAT
  // A slot counts as FREE for a request if it was FREE two cycles back
  // (FRAME_REQ_LATENCY) and no grant took it in either of those cycles.
  logic [1:0] free_now;
  logic [1:0] granted_now;
  logic [1:0] free_back_q [2];
  logic [1:0] granted_back_q [2];
  logic [1:0] free_at_beat;

  for (genvar s = 0; s < 2; s++) begin : g_free_now
    assign free_now[s]    = slot_state[s] == SLOT_FREE;
    assign granted_now[s] = frame_grant && frame_slot == s[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_back_q    <= '{2'b11, 2'b11};
      granted_back_q <= '{2'b00, 2'b00};
    end else begin
      free_back_q    <= '{free_now, free_back_q[0]};
      granted_back_q <= '{granted_now, granted_back_q[0]};
    end
  end

  assign free_at_beat = free_back_q[1] & ~granted_back_q[1] & ~granted_back_q[0];

  // NEXT-CYCLE INPUTS
  // They lead the request inputs by one cycle, except the validity while
  // ENABLE is 0.
  logic start_next_q;
  logic enable_next_q;
  logic valid_next_q;
  logic grant_next_q;

  always_ff @(posedge clk_i) begin
    start_next_q  <= frame_start_next_i;
    enable_next_q <= enable_next_i;
    valid_next_q  <= valid_next_i;
    grant_next_q  <= frame_grant_next;
  end

  // ENVIRONMENT
  logic [1:0] writing;
  logic [1:0] draining;
  logic [1:0] in_back;

  for (genvar s = 0; s < 2; s++) begin : g_roles
    assign writing[s]  = slot_state[s] == SLOT_FRONT && !aborted_q[s];
    assign draining[s] = slot_state[s] == SLOT_FRONT && aborted_q[s];
    assign in_back[s]  = slot_state[s] == SLOT_BACK;
  end

  always_comb begin
    assume (rst_ni == past_valid_q);
    if (!rst_ni) begin
      assume (!frame_start_i && !frame_start_next_i);
    end
    if (rst_ni) begin
      assume (frame_start_i == start_next_q);
      assume (enable_i == enable_next_q);
      if (enable_i) begin
        assume (config_valid_i == valid_next_q);
      end
      if (frame_start_i && config_valid_i) begin
        assume (committed_i.n_log2 >= NLOG2_W'(7) && committed_i.n_log2 <= NLOG2_W'(RANGE_W));
      end
      if (frame_abort_i) begin
        assume (writing[frame_abort_slot_i]);
      end
      if (front_done_i) begin
        assume (writing[front_done_slot_i]);
      end
      if (frame_abort_i && front_done_i) begin
        assume (frame_abort_slot_i != front_done_slot_i);
      end
      if (abort_done_i) begin
        assume (draining[abort_done_slot_i]);
      end
      if (wm_valid_i) begin
        assume (in_back[wm_slot_i] && taken_q[wm_slot_i]);
      end
      if (snap_done_i) begin
        assume (in_back[snap_done_slot_i]);
      end
      if (hdr_done_i) begin
        assume (in_back[hdr_done_slot_i] && complete[hdr_done_slot_i]);
      end
    end
  end

  // PROPERTIES
  logic other;
  logic other_waiting;

  assign other = !dop_frame_slot;
  assign other_waiting = slot_state[other] != SLOT_FREE && !aborted_q[other] && !taken_q[other];

  always_comb begin
    if (rst_ni && past_valid_q) begin
      if (frame_grant) begin
        assert (slot_state[frame_slot] == SLOT_FREE);
        assert (free_at_beat[frame_slot]);
        assert (!free_at_beat[0] || !frame_slot);
        assert (enable_i && config_valid_i);
      end
      if (frame_start_i && enable_i && config_valid_i && free_at_beat != 2'b00) begin
        assert (frame_grant);
      end
      assert ((free_at_beat & ~free_now) == 2'b00);
      assert (frame_grant == grant_next_q);
      if (dop_frame_valid) begin
        assert (slot_state[dop_frame_slot] == SLOT_BACK);
        assert (!aborted_q[dop_frame_slot] && !taken_q[dop_frame_slot]);
        assert (!other_waiting || !younger_q[dop_frame_slot]);
      end
      for (int s = 0; s < 2; s++) begin
        assert (slot_state[s] inside {SLOT_FREE, SLOT_FRONT, SLOT_BACK});
        if (state_prev_q[s] == SLOT_FREE) begin
          assert (slot_state[s] != SLOT_BACK);
        end
        if (state_prev_q[s] == SLOT_FRONT && slot_state[s] == SLOT_BACK) begin
          assert (front_done_prev_q[s] && !aborted_prev_q[s]);
        end
        if (state_prev_q[s] == SLOT_FRONT && slot_state[s] == SLOT_FREE) begin
          assert (abort_done_prev_q[s] && aborted_prev_q[s]);
        end
        if (state_prev_q[s] == SLOT_BACK) begin
          assert (slot_state[s] != SLOT_FRONT);
        end
        if (state_prev_q[s] == SLOT_BACK && slot_state[s] == SLOT_FREE) begin
          assert (back_ready_prev_q[s]);
        end
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_ni && past_valid_q) begin
      cover (state_prev_q[1] == SLOT_BACK && slot_state[1] == SLOT_FREE);
      cover (state_prev_q[0] == SLOT_FRONT && slot_state[0] == SLOT_FREE);
      cover (dop_frame_valid && other_waiting && dop_frame_slot);
      cover (slot_state == {SLOT_BACK, SLOT_BACK} && taken_q == 2'b00);
      cover (frame_grant && draining[!frame_slot]);
      cover (frame_grant && frame_grant_next);
      cover (frame_start_next_i && enable_next_i && valid_next_i && !frame_grant_next);
      cover (frame_start_i && enable_i && config_valid_i && free_now != 2'b00
             && free_at_beat == 2'b00);
    end
  end

endmodule
