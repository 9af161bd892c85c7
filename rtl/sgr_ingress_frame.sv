// Frame records, aborts, frame end and saturation counts of the ingress.
`include "sgr_assert.svh"

module sgr_ingress_frame
  import sgr_pkg::*;
#(
  localparam int unsigned CH_PER_PORT = 4
) (
  input logic clk_i,
  input logic rst_ni,
  // FRAME REQUEST AND THE SEQUENCER ANSWER
  input logic [NUM_PORTS-1:0] request_i,  // stage B
  input logic [NUM_PORTS-1:0] answer_i,  // stage C
  input logic frame_grant_i,
  input logic frame_slot_i,
  input logic [FRAME_W-1:0] frame_num_i,
  // Only the range size, loops, MIMO mode and chirp timeout are used here
  /* verilator lint_off UNUSEDSIGNAL */
  input profile_t frame_prof_i,
  /* verilator lint_on UNUSEDSIGNAL */
  // FRAME ENTERED BY EACH PORT
  output logic [NUM_PORTS-1:0] enter_granted_o,
  output logic [NUM_PORTS-1:0] enter_slot_o,
  output logic [NUM_PORTS-1:0] enter_half_o,
  // FRAME RECORDS BY SLOT
  output logic [1:0][FRAME_W-1:0] rec_frame_o,
  output logic [1:0][NLOG2_W-1:0] rec_n_log2_o,
  output logic [1:0][CHIRP_W-1:0] rec_last_chirp_o,
  output logic [1:0] rec_ddm_o,  // one chirp per loop, all in slot 0
  output logic [1:0][15:0] rec_timeout_o,
  output logic rec_busy_o,
  // PORT EVENTS
  input logic [NUM_PORTS-1:0] port_write_i,
  input logic [NUM_PORTS-1:0] port_enter_i,
  input logic [NUM_PORTS-1:0] port_done_i,
  input logic [NUM_PORTS-1:0] port_done_slot_i,
  input logic [NUM_PORTS-1:0] port_start_abort_i,
  input logic [NUM_PORTS-1:0] port_overflow_i,
  input logic [NUM_PORTS-1:0] port_overflow_slot_i,
  input logic [NUM_PORTS-1:0] port_stray_i,
  input logic [NUM_PORTS-1:0] port_stray_done_i,
  input logic [NUM_PORTS-1:0] port_excess_i,
  input logic [NUM_PORTS-1:0] port_slot_i,
  input logic [NUM_PORTS-1:0] port_half_i,
  input logic [NUM_PORTS-1:0][CH_PER_PORT-1:0][1:0] sat_inc_i,  // one per saturated sample
  input err_flags_t [1:0] slot_raised_i,  // chirp-buffer flags raised this cycle
  // SLOTS ABORTED IN THIS CYCLE
  output logic [1:0] abort_o,
  output logic [1:0] start_abort_o,
  // FRAME ABORT
  output logic frame_abort_o,
  output logic frame_abort_slot_o,
  output logic [FRAME_W-1:0] frame_abort_num_o,
  output abort_reason_t frame_abort_reason_o,
  output err_flags_t frame_abort_flags_o,
  // FRAME RECEIVED
  output logic frame_end_o,
  output logic frame_end_slot_o,
  output logic [31:0] frame_end_sat_o,
  // STATUS
  output logic [NUM_RX-1:0][15:0] sat_count_o,
  output logic [31:0] dropped_beats_o,
  output logic [31:0] excess_chirps_o,
  // FRAME ERRORS AFTER A PORT'S LAST CHIRP
  output logic err_valid_o,
  output logic err_slot_o,
  output err_flags_t err_flags_o,
  output logic err_status_only_o,  // frame no longer holds err_slot_o
  // PORTS STILL WITH A FRAME THAT HAS LOST ITS SLOT
  output logic [NUM_PORTS-1:0] port_gone_o
);

  localparam int unsigned SAT_W = 28;  // exact per-port count of one frame

  logic request_active;
  logic answer_active;
  logic [1:0] abort_now;  // slots aborted in this cycle

  assign request_active = |request_i;
  assign answer_active  = |answer_i;

  // SEQUENCER ANSWER
  logic               grant_q;
  logic               grant_slot_q;
  logic [FRAME_W-1:0] grant_num_q;
  logic [NLOG2_W-1:0] grant_n_log2_q;
  logic [CHIRP_W-1:0] grant_last_chirp_q;
  logic               grant_ddm_q;
  logic [       15:0] grant_timeout_q;
  logic               grant_ddm;

  // Chirps per frame are L * NUM_TX = 12 * L in TDM, so the last index is
  // 8L + 4L - 1, and L in DDM.
  assign grant_ddm = frame_prof_i.mimo == MIMO_DDM;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= 1'b0;
      grant_slot_q <= 1'b0;
      grant_num_q <= '0;
      grant_n_log2_q <= '0;
      grant_last_chirp_q <= '0;
      grant_ddm_q <= 1'b0;
      grant_timeout_q <= '0;
    end else if (request_active) begin
      grant_q <= frame_grant_i;
      grant_slot_q <= frame_slot_i;
      grant_num_q <= frame_num_i;
      grant_n_log2_q <= frame_prof_i.n_log2;
      grant_last_chirp_q <= grant_ddm ? (CHIRP_W'(1) << frame_prof_i.l_log2) - CHIRP_W'(1) :
          (CHIRP_W'(8) << frame_prof_i.l_log2) + (CHIRP_W'(4) << frame_prof_i.l_log2) -
          CHIRP_W'(1);
      grant_ddm_q <= grant_ddm;
      grant_timeout_q <= frame_prof_i.chirp_timeout;
    end
  end

  // LATEST FRAME
  logic latest_granted_q;
  logic latest_slot_q;
  logic latest_half_q;
  logic request_half;

  always_comb begin
    request_half = 1'b0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (answer_i[p]) begin
        request_half = port_half_i[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latest_granted_q <= 1'b0;
      latest_slot_q <= 1'b0;
      latest_half_q <= 1'b0;
    end else if (answer_active) begin
      latest_granted_q <= grant_q && !abort_now[grant_slot_q];
      latest_slot_q <= grant_slot_q;
      latest_half_q <= request_half;
    end else if (abort_now[latest_slot_q]) begin
      latest_granted_q <= 1'b0;
    end
  end

  // A port that asked takes this cycle's answer, the others the latest one.
  // A port that joins the latest frame after its abort waits for its own next
  // frame start, as it does for a refused frame.
  assign enter_granted_o = (answer_i & {NUM_PORTS{grant_q}}) |
      (~answer_i & {NUM_PORTS{latest_granted_q}});
  assign enter_slot_o = (answer_i & {NUM_PORTS{grant_slot_q}}) |
      (~answer_i & {NUM_PORTS{latest_slot_q}});
  assign enter_half_o = (answer_i & {NUM_PORTS{request_half}}) |
      (~answer_i & {NUM_PORTS{latest_half_q}});

  // FRAME RECORDS BY SLOT
  logic [1:0]                rec_valid_q;
  logic [1:0][  FRAME_W-1:0] rec_frame_q;
  logic [1:0][  NLOG2_W-1:0] rec_n_log2_q;
  logic [1:0][  CHIRP_W-1:0] rec_last_chirp_q;
  logic [1:0]                rec_ddm_q;
  logic [1:0][         15:0] rec_timeout_q;
  logic [1:0][NUM_PORTS-1:0] rec_done_q;
  logic [1:0][  FRAME_W-1:0] rec_frame;
  logic [1:0][  NLOG2_W-1:0] rec_n_log2;
  logic [1:0][  CHIRP_W-1:0] rec_last_chirp;
  logic [1:0]                rec_ddm;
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
        rec_ddm[s] = grant_ddm_q;
        rec_timeout[s] = grant_timeout_q;
        rec_live[s] = 1'b1;
      end else begin
        rec_live[s] = rec_valid_q[s];
        rec_frame[s] = rec_frame_q[s];
        rec_n_log2[s] = rec_n_log2_q[s];
        rec_last_chirp[s] = rec_last_chirp_q[s];
        rec_ddm[s] = rec_ddm_q[s];
        rec_timeout[s] = rec_timeout_q[s];
      end
    end
  end

  assign rec_frame_o = rec_frame;
  assign rec_n_log2_o = rec_n_log2;
  assign rec_last_chirp_o = rec_last_chirp;
  assign rec_ddm_o = rec_ddm;
  assign rec_timeout_o = rec_timeout;
  assign rec_busy_o = rec_valid_q != '0;

  // ABORTS
  // Frame-start aborts are kept apart because they free banks for the
  // overflow check of the same cycle.
  logic [1:0] start_abort_now;
  logic [1:0] overflow_now;

  always_comb begin
    start_abort_now = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_start_abort_i[p]) begin
        start_abort_now[port_slot_i[p]] = 1'b1;
      end
    end
  end

  always_comb begin
    overflow_now = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_overflow_i[p]) begin
        overflow_now[port_overflow_slot_i[p]] = 1'b1;
      end
    end
  end

  assign abort_now = (start_abort_now | overflow_now) & rec_live;

  assign abort_o = abort_now;
  assign start_abort_o = start_abort_now;

  // PORTS WHOSE FRAME HAS LOST ITS SLOT
  // A grant is seen in its request cycle, a cycle before any port can enter
  // the new frame, so every port then holding the granted slot belongs to an
  // older frame. Its flags go to ERR_STATUS only, until it enters a frame.
  logic                 grant_request;
  logic [NUM_PORTS-1:0] gone_q;
  logic [NUM_PORTS-1:0] gone_set;
  logic [NUM_PORTS-1:0] gone;
  logic [NUM_PORTS-1:0] held_slot;  // slot after any entry in this cycle

  assign grant_request = request_active && frame_grant_i;
  assign held_slot = (port_enter_i & enter_slot_o) | (~port_enter_i & port_slot_i);
  assign gone_set = grant_request ? ~(held_slot ^ {NUM_PORTS{frame_slot_i}}) : '0;
  assign gone = gone_q | gone_set;
  assign port_gone_o = gone_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gone_q <= '0;
    end else begin
      gone_q <= gone_set | (gone_q & ~port_enter_i);
    end
  end

  // STREAM FLAGS RAISED PER SLOT
  // Kept from the grant so that an aborted frame can still report them.
  err_flags_t [1:0] raised;
  err_flags_t [1:0] frame_flags_q;
  err_flags_t [1:0] frame_flags_d;

  always_comb begin
    raised = slot_raised_i;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_stray_i[p] && !gone[p]) begin
        raised[port_slot_i[p]].chirp_long = 1'b1;
      end
      if (port_excess_i[p] && !gone[p]) begin
        raised[port_slot_i[p]].excess_chirps = 1'b1;
      end
    end
    for (int s = 0; s < 2; s++) begin
      frame_flags_d[s] = (grant_now && grant_slot_q == 1'(s)) ? raised[s] :
          frame_flags_q[s] | raised[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_flags_q <= '0;
    end else begin
      frame_flags_q <= frame_flags_d;
    end
  end

  // ABORT REPORT
  abort_reason_t [1:0] abort_why;

  for (genvar s = 0; s < 2; s++) begin : g_why
    assign abort_why[s].early_start = start_abort_now[s] && rec_live[s];
    assign abort_why[s].overflow = overflow_now[s] && rec_live[s];
  end

  logic [1:0] abort_pend_q, abort_pend_d;
  logic          [        1:0][FRAME_W-1:0] abort_num_q;
  abort_reason_t [        1:0]              abort_why_q;
  err_flags_t    [        1:0]              abort_flags_q;
  logic                                     abort_out_q;
  logic                                     abort_out_slot_q;
  logic          [FRAME_W-1:0]              abort_out_num_q;
  abort_reason_t                            abort_out_why_q;
  err_flags_t                               abort_out_flags_q;
  logic                                     abort_pick;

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
      abort_why_q <= '0;
      abort_flags_q <= '0;
      abort_out_q <= 1'b0;
      abort_out_slot_q <= 1'b0;
      abort_out_num_q <= '0;
      abort_out_why_q <= '0;
      abort_out_flags_q <= '0;
    end else begin
      abort_pend_q <= abort_pend_d;
      for (int s = 0; s < 2; s++) begin
        if (abort_now[s]) begin
          abort_num_q[s]   <= rec_frame[s];
          abort_why_q[s]   <= abort_why[s];
          abort_flags_q[s] <= frame_flags_d[s];
        end
      end
      abort_out_q <= abort_pend_q != '0;
      abort_out_slot_q <= abort_pick;
      abort_out_num_q <= abort_num_q[abort_pick];
      abort_out_why_q <= abort_pend_q != '0 ? abort_why_q[abort_pick] : '0;
      abort_out_flags_q <= abort_pend_q != '0 ? abort_flags_q[abort_pick] : '0;
    end
  end

  assign frame_abort_o = abort_out_q;
  assign frame_abort_slot_o = abort_out_slot_q;
  assign frame_abort_num_o = abort_out_num_q;
  assign frame_abort_reason_o = abort_out_why_q;
  assign frame_abort_flags_o = abort_out_flags_q;

  // RECORD UPDATE
  logic [1:0] end_now;

  always_comb begin
    end_now = '0;
    for (int s = 0; s < 2; s++) begin
      logic [NUM_PORTS-1:0] done_mask;
      done_mask = rec_done_q[s];
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_done_i[p] && port_done_slot_i[p] == 1'(s)) begin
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
      rec_ddm_q <= '0;
      rec_timeout_q <= '0;
      rec_done_q <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        rec_frame_q[s] <= rec_frame[s];
        rec_n_log2_q[s] <= rec_n_log2[s];
        rec_last_chirp_q[s] <= rec_last_chirp[s];
        rec_ddm_q[s] <= rec_ddm[s];
        rec_timeout_q[s] <= rec_timeout[s];
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (port_done_i[p] && port_done_slot_i[p] == 1'(s)) begin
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
        beat_total = beat_total + SAT_W'(sat_inc_i[p][c]);
      end
    end

    assign total_next = port_total_q[p] + (port_write_i[p] ? beat_total : '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ch_count_q[p]   <= '0;
        ch_final_q[p]   <= '0;
        port_total_q[p] <= '0;
        port_final_q[p] <= '0;
      end else begin
        for (int c = 0; c < CH_PER_PORT; c++) begin
          logic [16:0] count_next;
          count_next = 17'(ch_count_q[p][c]) + 17'(port_write_i[p] ? sat_inc_i[p][c] : 2'd0);
          if (port_done_i[p]) begin
            if (port_enter_i[p]) begin
              ch_final_q[p][c] <= ch_count_q[p][c];
            end else begin
              ch_final_q[p][c] <= count_next[16] ? 16'hffff : count_next[15:0];
            end
          end
          if (port_enter_i[p]) begin
            ch_count_q[p][c] <= port_write_i[p] ? 16'(sat_inc_i[p][c]) : '0;
          end else begin
            ch_count_q[p][c] <= count_next[16] ? 16'hffff : count_next[15:0];
          end
        end
        if (port_done_i[p]) begin
          port_final_q[p] <= port_enter_i[p] ? port_total_q[p] : total_next;
        end
        if (port_enter_i[p]) begin
          port_total_q[p] <= port_write_i[p] ? beat_total : '0;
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

  // DROPPED BEATS, EXCESS CHIRPS AND THEIR FRAME FLAGS
  // Flags after a port's last chirp wait in one entry per slot and one for
  // frames that have lost their slot. One entry goes to control per cycle,
  // the waiting entries in turn, so a port that keeps sending stray beats
  // holds up no other entry for more than two cycles.
  localparam logic [1:0] GONE = 2'd2;  // entry of frames without a slot

  logic [31:0] dropped_beats_q;
  logic [31:0] excess_chirps_q;
  logic [2:0] late_long_d, late_long_q;
  logic [2:0] late_excess_d, late_excess_q;
  logic [2:0] late_pend;
  logic [1:0] turn_q, turn_d;  // entry that goes first
  logic [1:0] err_pick;
  logic       err_send;
  logic       grant_moves;  // granted slot's entry goes to the gone entry

  assign late_pend = late_long_q | late_excess_q;

  // ENTRY SENT
  always_comb begin
    err_pick = turn_q;
    for (int k = 2; k >= 0; k--) begin
      logic [2:0] entry;
      entry = 3'(turn_q) + 3'(k);
      if (entry >= 3'd3) begin
        entry = entry - 3'd3;
      end
      if (late_pend[entry[1:0]]) begin
        err_pick = entry[1:0];
      end
    end
  end

  assign err_send = late_pend[err_pick];
  assign turn_d = !err_send ? turn_q : err_pick == GONE ? 2'd0 : err_pick + 2'd1;
  assign grant_moves = grant_request && late_pend[{1'b0, frame_slot_i}] &&
      !(err_send && err_pick == {1'b0, frame_slot_i});

  // ENTRY UPDATE
  always_comb begin
    late_long_d   = late_long_q;
    late_excess_d = late_excess_q;
    if (err_send) begin
      late_long_d[err_pick]   = 1'b0;
      late_excess_d[err_pick] = 1'b0;
    end

    if (grant_request) begin
      late_long_d[GONE] = late_long_d[GONE] | late_long_d[{1'b0, frame_slot_i}];
      late_excess_d[GONE] = late_excess_d[GONE] | late_excess_d[{1'b0, frame_slot_i}];
      late_long_d[{1'b0, frame_slot_i}] = 1'b0;
      late_excess_d[{1'b0, frame_slot_i}] = 1'b0;
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_stray_done_i[p]) begin
        late_long_d[gone[p] ? GONE : {1'b0, port_slot_i[p]}] = 1'b1;
      end
      if (port_excess_i[p]) begin
        late_excess_d[gone[p] ? GONE : {1'b0, port_slot_i[p]}] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_beats_q <= '0;
      excess_chirps_q <= '0;
      late_long_q     <= '0;
      late_excess_q   <= '0;
      turn_q          <= '0;
    end else begin
      dropped_beats_q <= dropped_beats_q + 32'($countones(port_stray_i));
      excess_chirps_q <= excess_chirps_q + 32'($countones(port_excess_i));
      late_long_q     <= late_long_d;
      late_excess_q   <= late_excess_d;
      turn_q          <= turn_d;
    end
  end

  always_comb begin
    err_flags_o               = '0;
    err_flags_o.chirp_long    = late_long_q[err_pick];
    err_flags_o.excess_chirps = late_excess_q[err_pick];
  end

  assign err_valid_o       = err_send;
  assign err_slot_o        = err_pick[0];
  assign err_status_only_o = err_send && err_pick == GONE;
  assign dropped_beats_o   = dropped_beats_q;
  assign excess_chirps_o   = excess_chirps_q;

  // CHECKS
  `SGR_ASSERT(one_end_per_cycle, end_now != 2'b11)
  `SGR_ASSERT(end_not_overlapping, end_now != '0 |-> !end_stage_q)
  `SGR_ASSERT(grant_into_free_record, grant_now |-> !rec_valid_q[grant_slot_q])
  `SGR_ASSERT(answer_follows_request, answer_active |-> $past(request_active))
  `SGR_COVER(overflow_seen, port_overflow_i != '0)
  `SGR_COVER(start_abort_seen, start_abort_now != '0)
  `SGR_COVER(both_reasons_seen, (start_abort_now & overflow_now & rec_live) != '0)
  `SGR_ASSERT(abort_has_reason, frame_abort_o |-> frame_abort_reason_o != '0)
  `SGR_ASSERT(turn_in_range, turn_q != 2'd3)
  `SGR_ASSERT(status_only_from_gone_entry, err_status_only_o |-> late_pend[GONE])
  `SGR_ASSERT(no_entry_into_granted_slot, grant_request |-> (port_enter_i & enter_granted_o & gone_set) == '0)
  `SGR_COVER(gone_flag_seen, ((port_stray_done_i | port_excess_i) & gone) != '0)
  `SGR_COVER(entry_moved_at_grant, grant_moves)

endmodule
