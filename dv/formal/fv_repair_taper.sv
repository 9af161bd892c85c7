module fv_repair_taper
  import sgr_pkg::*;
(
  input logic                               clk_i,
  input logic                               rst_ni,
  input frame_ctx_t [1:0]                   ctx_i,
  input logic                               advance_i,
  input logic                               in_valid_i,
  input lane_beat_t                         in_i,
  input logic                               in_first_i,
  input logic                               in_last_i,
  input logic       [1:0]                   in_zero_i,
  input logic       [1:0][REPAIR_POS_W-1:0] in_trail_i
);

  localparam int unsigned DEPTH = REPAIR_TAPER_MAX + 1;

  logic                                gold_valid;
  lane_beat_t                          gold_beat;
  logic       [1:0][REPAIR_GAIN_W-1:0] gold_gain;
  logic                                mutant_valid;
  lane_beat_t                          mutant_beat;
  logic       [1:0][REPAIR_GAIN_W-1:0] mutant_gain;

  sgr_repair_taper u_gold (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .ctx_i      (ctx_i),
    .advance_i  (advance_i),
    .in_valid_i (in_valid_i),
    .in_i       (in_i),
    .in_first_i (in_first_i),
    .in_last_i  (in_last_i),
    .in_zero_i  (in_zero_i),
    .in_trail_i (in_trail_i),
    .out_valid_o(gold_valid),
    .out_o      (gold_beat),
    .out_gain_o (gold_gain)
  );

  sgr_repair_taper_mutant u_mutant (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .ctx_i      (ctx_i),
    .advance_i  (advance_i),
    .in_valid_i (in_valid_i),
    .in_i       (in_i),
    .in_first_i (in_first_i),
    .in_last_i  (in_last_i),
    .in_zero_i  (in_zero_i),
    .in_trail_i (in_trail_i),
    .out_valid_o(mutant_valid),
    .out_o      (mutant_beat),
    .out_gain_o (mutant_gain)
  );

  // RESET IN THE FIRST CYCLE ONLY
  // Both copies start from the same state, which matters only for the
  // registers that have no reset.
  logic past_valid_q = 1'b0;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == past_valid_q);
    if (!past_valid_q) begin
      assume (u_gold.beat_q == u_mutant.beat_q);
      assume (u_gold.trail_q == u_mutant.trail_q);
      assume (u_gold.t1_beat_q == u_mutant.t1_beat_q);
      assume (u_gold.t1_zero_q == u_mutant.t1_zero_q);
      assume (u_gold.t1_taper_q == u_mutant.t1_taper_q);
      assume (u_gold.t1_pos_q == u_mutant.t1_pos_q);
      assume (u_gold.t1_taper_on_q == u_mutant.t1_taper_on_q);
      assume (u_gold.t2_beat_q == u_mutant.t2_beat_q);
      assume (u_gold.t2_zero_q == u_mutant.t2_zero_q);
      assume (u_gold.t2_taper_on_q == u_mutant.t2_taper_on_q);
      assume (u_gold.t2_table == u_mutant.t2_table);
    end
  end

  // OUTPUTS AND STATE
  // The control task proves the flags, counts and gains. The data task then
  // takes those as assumptions and proves the beats, which keeps each solver
  // run small. Every property holds in reset as well, and none is
  // conditional on it, so the solver can substitute the equal registers.
  // Slots at and above count_q are empty. Their zero and last flags are 0 in
  // both copies, and only the mutant may hold a first flag there.
`ifdef FV_DATA_TASK
  `define CONTROL_CHECK(prop) assume (prop)
  `define DATA_CHECK(prop) assert (prop)
`else
  `define CONTROL_CHECK(prop) assert (prop)
  `define DATA_CHECK(prop)
`endif

  always_comb begin
    `CONTROL_CHECK(gold_valid == mutant_valid);
    `CONTROL_CHECK(gold_gain == mutant_gain);
    `DATA_CHECK(gold_beat == mutant_beat);

    `CONTROL_CHECK(u_gold.count_q == u_mutant.count_q);
    `CONTROL_CHECK(32'(u_gold.count_q) <= DEPTH);
    `CONTROL_CHECK(u_gold.zero_q == u_mutant.zero_q);
    `CONTROL_CHECK(u_gold.last_q == u_mutant.last_q);
    `CONTROL_CHECK(u_gold.trail_q == u_mutant.trail_q);
    `DATA_CHECK(u_gold.beat_q == u_mutant.beat_q);
    for (int i = 0; i < DEPTH; i++) begin
      `CONTROL_CHECK(u_gold.beat_q[i].desc.slot == u_mutant.beat_q[i].desc.slot);
      if (32'(i) < 32'(u_gold.count_q)) begin
        `CONTROL_CHECK(u_gold.first_q[i] == u_mutant.first_q[i]);
      end else begin
        `CONTROL_CHECK(u_gold.zero_q[i] == '0);
        `CONTROL_CHECK(!u_gold.last_q[i]);
        `CONTROL_CHECK(!u_gold.first_q[i]);
      end
    end

    `CONTROL_CHECK(u_gold.t1_valid_q == u_mutant.t1_valid_q);
    `CONTROL_CHECK(u_gold.t1_zero_q == u_mutant.t1_zero_q);
    `CONTROL_CHECK(u_gold.t1_taper_q == u_mutant.t1_taper_q);
    `CONTROL_CHECK(u_gold.t1_pos_q == u_mutant.t1_pos_q);
    `CONTROL_CHECK(u_gold.t1_taper_on_q == u_mutant.t1_taper_on_q);
    `DATA_CHECK(u_gold.t1_beat_q == u_mutant.t1_beat_q);
    `CONTROL_CHECK(u_gold.t2_valid_q == u_mutant.t2_valid_q);
    `CONTROL_CHECK(u_gold.t2_zero_q == u_mutant.t2_zero_q);
    `CONTROL_CHECK(u_gold.t2_taper_on_q == u_mutant.t2_taper_on_q);
    `CONTROL_CHECK(u_gold.t2_table == u_mutant.t2_table);
    `DATA_CHECK(u_gold.t2_beat_q == u_mutant.t2_beat_q);
  end

endmodule
