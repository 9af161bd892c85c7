// Memory port counter snapshots and interference repair counts.
module sgr_ctrl_counts
  import sgr_pkg::*;
#(
  localparam int unsigned NUM_STATS = NUM_WR_CLIENTS + NUM_RD_CLIENTS,
  localparam int unsigned RUNS_W    = 16
) (
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  // MEMORY PORT COUNTERS
  input  logic                                       snapshot_i,
  input  logic                                       clear_i,
  input  logic          [NUM_STATS-1:0][       31:0] live_beats_i,
  input  logic          [NUM_STATS-1:0][       31:0] live_bursts_i,
  input  logic          [NUM_STATS-1:0][       31:0] live_active_i,
  output logic          [NUM_STATS-1:0][       31:0] beats_o,
  output logic          [NUM_STATS-1:0][       31:0] bursts_o,
  output logic          [NUM_STATS-1:0][       31:0] active_o,
  // REPAIR COUNTS
  input  logic                                       grant_i,
  input  logic                                       grant_slot_i,
  input  logic          [          1:0][FRAME_W-1:0] slot_frame_i,
  input  logic                                       repair_count_valid_i,
  input  repair_count_t                              repair_count_i,
  output logic          [         31:0]              repair_bursts_o,
  output logic          [         31:0]              repair_zeroed_o,
  output logic          [          1:0][ RUNS_W-1:0] slot_runs_o
);

  `include "sgr_assert.svh"

  // COUNTER SNAPSHOT
  // The memory port counters are never reset by software. A clear takes
  // their present values as the new zero, and a snapshot stores the counts
  // since that zero, so every client's three registers come from one cycle.
  logic [NUM_STATS-1:0][31:0] base_beats_q;
  logic [NUM_STATS-1:0][31:0] base_bursts_q;
  logic [NUM_STATS-1:0][31:0] base_active_q;
  logic [NUM_STATS-1:0][31:0] beats_q;
  logic [NUM_STATS-1:0][31:0] bursts_q;
  logic [NUM_STATS-1:0][31:0] active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_beats_q  <= '0;
      base_bursts_q <= '0;
      base_active_q <= '0;
      beats_q       <= '0;
      bursts_q      <= '0;
      active_q      <= '0;
    end else begin
      for (int c = 0; c < NUM_STATS; c++) begin
        if (snapshot_i) begin
          beats_q[c]  <= live_beats_i[c] - base_beats_q[c];
          bursts_q[c] <= live_bursts_i[c] - base_bursts_q[c];
          active_q[c] <= live_active_i[c] - base_active_q[c];
        end
        if (clear_i) begin
          base_beats_q[c]  <= live_beats_i[c];
          base_bursts_q[c] <= live_bursts_i[c];
          base_active_q[c] <= live_active_i[c];
        end
      end
    end
  end

  assign beats_o  = beats_q;
  assign bursts_o = bursts_q;
  assign active_o = active_q;

  // REPAIR COUNTS
  // The slot copy is taken only while the slot still holds the counted
  // frame, because the count of an aborted frame may arrive after its slot
  // was granted again.
  logic [      31:0]             repair_bursts_q;
  logic [      31:0]             repair_zeroed_q;
  logic [       1:0][RUNS_W-1:0] slot_runs_q;
  logic [RUNS_W-1:0]             runs_capped;

  assign runs_capped = (repair_count_i.runs > 32'(2 ** RUNS_W - 1)) ? '1 :
      RUNS_W'(repair_count_i.runs);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_bursts_q <= '0;
      repair_zeroed_q <= '0;
      slot_runs_q     <= '0;
    end else begin
      if (repair_count_valid_i) begin
        repair_bursts_q <= repair_count_i.runs;
        repair_zeroed_q <= repair_count_i.zeroed;
        if (repair_count_i.frame == slot_frame_i[repair_count_i.slot]) begin
          slot_runs_q[repair_count_i.slot] <= runs_capped;
        end
      end
      if (grant_i) begin
        slot_runs_q[grant_slot_i] <= '0;
      end
    end
  end

  assign repair_bursts_o = repair_bursts_q;
  assign repair_zeroed_o = repair_zeroed_q;
  assign slot_runs_o     = slot_runs_q;

  // ASSERTIONS
  `SGR_ASSERT(snapshot_since_zero, snapshot_i |=> beats_q[0] == $past
                                   (live_beats_i[0] - base_beats_q[0]))
  `SGR_ASSERT_KNOWN(runs_known, slot_runs_o)

  `SGR_COVER(snapshot_with_clear, snapshot_i && clear_i)
  `SGR_COVER(count_for_new_frame,
             repair_count_valid_i && (repair_count_i.frame != slot_frame_i[repair_count_i.slot]))

endmodule
