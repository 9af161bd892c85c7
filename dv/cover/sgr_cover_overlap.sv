// Angle work of one slot overlapping the range work of the other.
module sgr_cover_overlap
  import sgr_pkg::*;
(
  input logic              clk_i,
  input logic              rst_ni,
  input frame_ctx_t  [1:0] ctx_i,
  input slot_state_e [1:0] slot_state_i,
  input logic        [1:0] aborted_i,
  // ANGLE ENGINE STAGES
  input logic              gather_busy_i,
  input logic              gather_slot_i,
  input logic        [1:0] snap_busy_i,
  input logic        [1:0] snap_slot_i,
  input logic        [1:0] grid_full_i,
  input logic        [1:0] grid_slot_i,
  input logic        [1:0] tr_full_i,
  input logic        [1:0] tr_slot_i,
  input logic              pw_valid_i,
  input logic              pw_slot_i
);

  logic [1:0] angle_busy;
  logic [1:0] in_range_work;
  logic [1:0] new_profile;

  // A detection of slot s is held in some stage of the angle engine, from
  // the gather's intake to the power rows that feed the peak search.
  for (genvar s = 0; s < 2; s++) begin : g_slot
    assign angle_busy[s] = (gather_busy_i && gather_slot_i == s)
        || (snap_busy_i[0] && snap_slot_i[0] == s) || (snap_busy_i[1] && snap_slot_i[1] == s)
        || (grid_full_i[0] && grid_slot_i[0] == s) || (grid_full_i[1] && grid_slot_i[1] == s)
        || (tr_full_i[0] && tr_slot_i[0] == s) || (tr_full_i[1] && tr_slot_i[1] == s)
        || (pw_valid_i && pw_slot_i == s);
    assign in_range_work[s] = slot_state_i[s] == SLOT_FRONT && !aborted_i[s];
    assign new_profile[s] = ctx_i[s].prof.n_log2 != ctx_i[1-s].prof.n_log2
        || ctx_i[s].prof.l_log2 != ctx_i[1-s].prof.l_log2;
  end

  profile_change_during_angle :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (angle_busy[1] && in_range_work[0] && new_profile[0])
    || (angle_busy[0] && in_range_work[1] && new_profile[1]));

endmodule
