// Frame sequencer: cube slot ownership, frame contexts and back-end order.
module sgr_ctrl_seq
  import sgr_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  // CONFIGURATION
  input logic enable_i,  // as at the frame-start beat, like the profile
  input logic config_valid_i,
  input profile_t committed_i,
  input addr_t [1:0] cube_base_i,
  input addr_t [1:0] power_base_i,
  // FRAME REQUEST
  input logic frame_start_next_i,  // frame_start_i of the next cycle
  input logic enable_next_i,  // enable_i of the next cycle
  input logic valid_next_i,  // config_valid_i of the next cycle while ENABLE is set
  output logic frame_grant_next_o,  // frame_grant_o of the next cycle
  output logic grant_ready_next_o,  // a request in the next cycle would be granted
  input logic frame_start_i,
  output logic frame_grant_o,
  output logic frame_slot_o,
  output logic [FRAME_W-1:0] frame_num_o,
  output profile_t frame_prof_o,
  output logic refuse_o,
  output logic [2:0] refuse_reason_o,  // disabled, no free slot, invalid
  // FRONT END
  input logic frame_abort_i,
  input logic frame_abort_slot_i,
  input logic frame_end_i,
  input logic frame_end_slot_i,
  input logic [31:0] frame_end_sat_i,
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
  output logic [FRAME_W-1:0] done_frame_o,
  // FRAME ERRORS
  input logic [NUM_ERR_SOURCES-1:0] err_valid_i,
  input logic [NUM_ERR_SOURCES-1:0] err_slot_i,
  input err_flags_t [NUM_ERR_SOURCES-1:0] err_flags_i,
  input logic [NUM_ERR_SOURCES-1:0] err_status_only_i,  // frame has lost the slot
  // SLOTS
  output slot_state_e [1:0] slot_state_o,
  output frame_ctx_t [1:0] ctx_o,
  output err_flags_t [1:0] slot_err_o,
  output logic [1:0][31:0] slot_sat_o,
  output logic [1:0] dop_done_o,
  output logic [1:0][RANGE_W:0] wm_o
);

  `include "sgr_assert.svh"

  localparam int unsigned NUM_UNITS = NUM_ERR_SOURCES;

  slot_state_e [        1:0]            state_q;
  slot_state_e [        1:0]            state_d;
  frame_ctx_t  [        1:0]            ctx_q;
  err_flags_t  [        1:0]            err_q;
  logic        [        1:0][     31:0] sat_q;
  logic        [        1:0][RANGE_W:0] wm_q;
  logic        [        1:0]            aborted_q;
  logic        [        1:0]            dop_given_q;  // offered to and taken by the Doppler engine
  logic        [        1:0]            snap_seen_q;
  logic        [        1:0]            hdr_seen_q;
  logic        [FRAME_W-1:0]            next_frame_q;
  logic                                 newest_q;  // slot of the most recent grant

  // FRAME REQUEST
  logic        [        1:0]            free;
  logic        [        1:0]            taken;  // slot granted in this cycle
  logic        [        1:0]            free_at_beat;
  logic                                 disabled;
  logic                                 no_slot;
  logic                                 invalid;

  for (genvar s = 0; s < 2; s++) begin : g_free
    assign free[s]  = state_q[s] == SLOT_FREE;
    assign taken[s] = frame_grant_o && (frame_slot_o == s[0]);
  end

  // SLOTS AS AT THE BEAT
  // The request is answered with the slot states of its frame-start beat's
  // cycle. One port's frame-start beats one or two cycles apart put two
  // requests in flight, so every grant also clears its slot in the history.
  logic [FRAME_REQ_LATENCY-1:0][1:0] free_history_q;
  logic [  FRAME_REQ_LATENCY:0][1:0] free_history;

  assign free_history = {free_history_q, free};
  assign free_at_beat = free_history[FRAME_REQ_LATENCY];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_history_q <= '1;
    end else begin
      for (int k = 0; k < FRAME_REQ_LATENCY; k++) begin
        free_history_q[k] <= free_history[k] & ~taken;
      end
    end
  end

  assign disabled        = !enable_i;
  assign no_slot         = free_at_beat == 2'b00;
  assign invalid         = !config_valid_i;

  assign frame_grant_o   = frame_start_i && !disabled && !no_slot && !invalid;
  assign frame_slot_o    = !free_at_beat[0];
  assign frame_num_o     = next_frame_q;
  assign frame_prof_o    = committed_i;
  assign refuse_o        = frame_start_i && !frame_grant_o;
  assign refuse_reason_o = refuse_o ? {disabled, no_slot, invalid} : 3'b000;

  // GRANT OF THE NEXT CYCLE
  // The same decision one cycle ahead, on the slots that the history will
  // hold for the next request. It locks the frame's table banks a cycle
  // before its grant.
  logic [1:0] free_next;

  assign free_next = free_history[FRAME_REQ_LATENCY-1] & ~taken;
  assign grant_ready_next_o = enable_next_i && valid_next_i && (free_next != 2'b00);
  assign frame_grant_next_o = frame_start_next_i && grant_ready_next_o;

  // DOPPLER COMPLETION
  logic [1:0] complete;

  for (genvar s = 0; s < 2; s++) begin : g_done
    assign dop_done_o[s] = wm_q[s] == ((RANGE_W + 1)'(1) << ctx_q[s].prof.n_log2);
    assign complete[s]   = dop_done_o[s] && snap_seen_q[s] && hdr_seen_q[s];
  end

  // SLOT STATES
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      state_d[s] = state_q[s];
      unique case (state_q[s])
        SLOT_FREE: begin
          if (frame_grant_o && (frame_slot_o == s[0])) begin
            state_d[s] = SLOT_FRONT;
          end
        end
        SLOT_FRONT: begin
          if (front_done_i && (front_done_slot_i == s[0])) begin
            state_d[s] = SLOT_BACK;
          end else if (abort_done_i && (abort_done_slot_i == s[0])) begin
            state_d[s] = SLOT_FREE;
          end
        end
        SLOT_BACK: begin
          if (complete[s]) begin
            state_d[s] = SLOT_FREE;
          end
        end
        default: begin
          state_d[s] = SLOT_FREE;
        end
      endcase
    end
  end

  // BACK-END ORDER
  // Frames reach BACK in grant order, so the Doppler engine is offered the
  // older slot first and the newer one only once the older has been taken,
  // has gone FREE, or was aborted.
  logic [1:0] eligible;
  logic       older;
  logic       candidate;

  for (genvar s = 0; s < 2; s++) begin : g_eligible
    assign eligible[s] = (state_q[s] != SLOT_FREE) && !aborted_q[s] && !dop_given_q[s];
  end

  assign older             = !newest_q;
  assign candidate         = eligible[older] ? older : newest_q;
  assign dop_frame_valid_o = eligible[candidate] && (state_q[candidate] == SLOT_BACK);
  assign dop_frame_slot_o  = candidate;

  // ERROR FLAGS PER SLOT
  // A status-only event belongs to a frame that no longer holds the slot, so
  // it sets ERR_STATUS alone and stays out of the flags of the slot's frame.
  err_flags_t [1:0] err_set;

  always_comb begin
    err_set = '0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (err_valid_i[u] && !err_status_only_i[u]) begin
        err_set[err_slot_i[u]] = err_set[err_slot_i[u]] | err_flags_i[u];
      end
    end
  end

  // SLOT REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= {SLOT_FREE, SLOT_FREE};
      ctx_q        <= '0;
      err_q        <= '0;
      sat_q        <= '0;
      wm_q         <= '0;
      aborted_q    <= '0;
      dop_given_q  <= '0;
      snap_seen_q  <= '0;
      hdr_seen_q   <= '0;
      next_frame_q <= '0;
      newest_q     <= 1'b0;
    end else begin
      state_q <= state_d;

      for (int s = 0; s < 2; s++) begin
        err_q[s] <= err_q[s] | err_set[s];
      end

      if (frame_abort_i) begin
        aborted_q[frame_abort_slot_i] <= 1'b1;
      end
      if (frame_end_i) begin
        sat_q[frame_end_slot_i] <= frame_end_sat_i;
      end
      if (dop_frame_valid_o && dop_frame_ready_i) begin
        dop_given_q[dop_frame_slot_o] <= 1'b1;
      end
      if (wm_valid_i) begin
        wm_q[wm_slot_i] <= wm_count_i;
      end
      if (snap_done_i) begin
        snap_seen_q[snap_done_slot_i] <= 1'b1;
      end
      if (hdr_done_i) begin
        hdr_seen_q[hdr_done_slot_i] <= 1'b1;
      end

      // Grant last, so a new frame starts from clean slot state
      if (frame_grant_o) begin
        ctx_q[frame_slot_o].prof       <= committed_i;
        ctx_q[frame_slot_o].frame      <= next_frame_q;
        ctx_q[frame_slot_o].cube_base  <= cube_base_i[frame_slot_o];
        ctx_q[frame_slot_o].power_base <= power_base_i[frame_slot_o];
        err_q[frame_slot_o]            <= '0;
        sat_q[frame_slot_o]            <= '0;
        wm_q[frame_slot_o]             <= '0;
        aborted_q[frame_slot_o]        <= 1'b0;
        dop_given_q[frame_slot_o]      <= 1'b0;
        snap_seen_q[frame_slot_o]      <= 1'b0;
        hdr_seen_q[frame_slot_o]       <= 1'b0;
        next_frame_q                   <= next_frame_q + 1'b1;
        newest_q                       <= frame_slot_o;
      end
    end
  end

  assign slot_state_o = state_q;
  assign ctx_o        = ctx_q;
  assign slot_err_o   = err_q;
  assign slot_sat_o   = sat_q;
  assign wm_o         = wm_q;
  assign done_frame_o = ctx_q[hdr_done_slot_i].frame;

  // ASSERTIONS
  logic [1:0] writing;  // FRONT and not aborted
  logic [1:0] draining;  // FRONT and aborted
  logic [1:0] in_back;
  logic       offer_waiting;

  for (genvar s = 0; s < 2; s++) begin : g_check_state
    assign writing[s]  = (state_q[s] == SLOT_FRONT) && !aborted_q[s];
    assign draining[s] = (state_q[s] == SLOT_FRONT) && aborted_q[s];
    assign in_back[s]  = state_q[s] == SLOT_BACK;
  end

  assign offer_waiting = dop_frame_valid_o && !dop_frame_ready_i;

  `SGR_ASSERT(grant_takes_free_slot, frame_grant_o |-> free[frame_slot_o])
  `SGR_ASSERT(beat_free_still_free, (free_at_beat & ~free) == 2'b00)
  `SGR_ASSERT(grant_or_refuse, frame_start_i |-> (frame_grant_o ^ refuse_o))
  `SGR_ASSERT(distinct_frames, (free == 2'b00) |-> (ctx_q[0].frame != ctx_q[1].frame))
  `SGR_ASSERT(abort_of_writing, frame_abort_i |-> writing[frame_abort_slot_i])
  `SGR_ASSERT(front_done_of_writing, front_done_i |-> writing[front_done_slot_i])
  `SGR_ASSERT(abort_done_of_draining, abort_done_i |-> draining[abort_done_slot_i])
  `SGR_ASSERT(watermark_of_back, wm_valid_i |-> in_back[wm_slot_i])
  `SGR_ASSERT(snap_done_of_back, snap_done_i |-> in_back[snap_done_slot_i])
  `SGR_ASSERT(hdr_done_of_back, hdr_done_i |-> in_back[hdr_done_slot_i])
  `SGR_ASSERT(hdr_after_doppler, hdr_done_i |-> dop_done_o[hdr_done_slot_i])
  `SGR_ASSERT(offer_held, offer_waiting |=> dop_frame_valid_o && $stable(dop_frame_slot_o))
  `SGR_ASSERT(offer_older_first,
              dop_frame_valid_o && (eligible == 2'b11) |-> dop_frame_slot_o == older)

  for (genvar s = 0; s < 2; s++) begin : g_slot_checks
    logic free_to_front;
    logic front_to_back;
    logic front_to_free;
    logic back_to_free;

    assign free_to_front = (state_q[s] == SLOT_FREE) && (state_d[s] == SLOT_FRONT);
    assign front_to_back = (state_q[s] == SLOT_FRONT) && (state_d[s] == SLOT_BACK);
    assign front_to_free = (state_q[s] == SLOT_FRONT) && (state_d[s] == SLOT_FREE);
    assign back_to_free  = (state_q[s] == SLOT_BACK) && (state_d[s] == SLOT_FREE);

    `SGR_ASSERT(state_legal, state_q[s] inside {SLOT_FREE, SLOT_FRONT, SLOT_BACK})
    `SGR_ASSERT(free_never_to_back, (state_q[s] == SLOT_FREE) |-> (state_d[s] != SLOT_BACK))
    `SGR_ASSERT(back_never_to_front, (state_q[s] == SLOT_BACK) |-> (state_d[s] != SLOT_FRONT))
    `SGR_ASSERT(free_to_front_on_grant, free_to_front |-> frame_grant_o && (frame_slot_o == s[0]))
    `SGR_ASSERT(front_to_back_on_done, front_to_back |-> front_done_i && !aborted_q[s])
    `SGR_ASSERT(front_to_free_on_abort, front_to_free |-> abort_done_i && aborted_q[s])
    `SGR_ASSERT(back_to_free_complete, back_to_free |-> complete[s] && dop_given_q[s])
    `SGR_ASSERT(taken_only_in_back, dop_given_q[s] && !free[s] |-> in_back[s])
  end

  `SGR_ASSERT_KNOWN(grant_known, frame_grant_o)
  `SGR_ASSERT_KNOWN(dop_valid_known, dop_frame_valid_o)

  `SGR_COVER(grant_while_draining, frame_grant_o && draining[!frame_slot_o])
  `SGR_COVER(both_back, in_back == 2'b11)
  `SGR_COVER(status_only_event, (err_valid_i & err_status_only_i) != '0)

endmodule
