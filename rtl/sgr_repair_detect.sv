// Interference burst detector of the repair unit, one channel pair per cycle.
`include "sgr_assert.svh"

module sgr_repair_detect
  import sgr_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  frame_ctx_t    [1:0]                   ctx_i,
  input  logic                                  advance_i,      // every stage of the unit moves
  // INPUT
  input  logic                                  in_valid_i,
  input  lane_beat_t                            in_i,           // samples after DC removal
  // OUTPUT
  output logic                                  out_valid_o,    // one decided pair, not registered
  output lane_beat_t                            out_o,
  output logic                                  out_first_o,    // sample 0 of the chirp
  output logic                                  out_last_o,     // sample N - 1 of the chirp
  output logic          [1:0]                   out_zero_o,
  output logic          [1:0][REPAIR_POS_W-1:0] out_trail_o,    // samples since the last zeroed one
  // FRAME COUNTS
  output logic                                  count_valid_o,
  output repair_count_t                         count_o
);

  localparam int unsigned THRESH_W = 8;  // 1/16 steps
  localparam int unsigned ENV_SUM_W = REPAIR_ENV_W + 4;  // 15 * H + t before the shift
  localparam int unsigned STATE_W = $bits(repair_state_t);
  localparam int unsigned COUNT_W = 32;
  localparam logic [REPAIR_POS_W-1:0] TRAIL_NONE = REPAIR_POS_W'(REPAIR_TAPER_MAX + 1);

  typedef logic [REPAIR_MAG_W-1:0] mag_t;
  typedef logic [REPAIR_ENV_W-1:0] env_t;
  typedef logic [ENV_SUM_W-1:0] env_sum_t;

  // ARITHMETIC
  function automatic mag_t abs16(input logic signed [SAMPLE_W-1:0] x);
    return x[SAMPLE_W-1] ? mag_t'(-x) : mag_t'(x);
  endfunction

  // max(|i|, |q|) + min(|i|, |q|) / 2, at most 49,152
  function automatic mag_t magnitude(input cplx_t x);
    mag_t a;
    mag_t b;
    a = abs16(x.i);
    b = abs16(x.q);
    return (a > b) ? a + (b >> 1) : b + (a >> 1);
  endfunction

  function automatic logic [COUNT_W-1:0] sat_add(input logic [COUNT_W-1:0] a, input logic [1:0] b);
    logic [COUNT_W:0] sum;
    sum = (COUNT_W + 1)'(a) + (COUNT_W + 1)'(b);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  // MAGNITUDE
  logic                       p4_valid_q;
  lane_beat_t                 p4_beat_q;
  logic                       p4_first_q;
  logic                       p4_last_q;
  mag_t       [          1:0] p4_mag_q;
  logic       [2*STATE_W-1:0] saved_data;  // both channels of the pair
  logic       [   NUM_RX-1:0] saved_valid_q;
  logic                       state_rd_en;

  assign state_rd_en = advance_i && in_valid_i && in_i.index == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p4_valid_q <= 1'b0;
    end else if (advance_i) begin
      p4_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      p4_beat_q  <= in_i;
      p4_first_q <= in_i.index == '0;
      p4_last_q  <= in_i.index == RANGE_W'((32'd1 << in_i.desc.n_log2) - 32'd1);
      for (int k = 0; k < 2; k++) begin
        p4_mag_q[k] <= magnitude(in_i.sample[k]);
      end
    end
  end

  // THRESHOLD AND START STATE
  // The product repair_thresh * m is taken here, a stage ahead of the
  // envelope loop, so the loop holds only its update add and compare.
  logic                               p5_valid_q;
  lane_beat_t                         p5_beat_q;
  logic                               p5_first_q;
  logic                               p5_last_q;
  logic                               p5_en_q;
  logic          [REPAIR_BURST_W-1:0] p5_max_burst_q;
  mag_t          [               1:0] p5_mag_q;
  env_t          [               1:0] p5_scaled_q;  // t = repair_thresh * m
  repair_state_t [               1:0] p5_start_q;
  logic                               p4_en;
  logic          [      THRESH_W-1:0] p4_thresh;
  logic          [REPAIR_BURST_W-1:0] p4_max_burst;

  assign p4_en = ctx_i[p4_beat_q.desc.slot].prof.repair_en;
  assign p4_thresh = ctx_i[p4_beat_q.desc.slot].prof.repair_thresh;
  assign p4_max_burst = ctx_i[p4_beat_q.desc.slot].prof.repair_max_burst;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p5_valid_q <= 1'b0;
    end else if (advance_i) begin
      p5_valid_q <= p4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      p5_beat_q <= p4_beat_q;
      p5_first_q <= p4_first_q;
      p5_last_q <= p4_last_q;
      p5_en_q <= p4_en;
      p5_max_burst_q <= p4_max_burst;
      p5_mag_q <= p4_mag_q;
      for (int k = 0; k < 2; k++) begin
        env_t scaled;
        scaled = env_t'(p4_thresh) * env_t'(p4_mag_q[k]);
        p5_scaled_q[k] <= scaled;
        // A channel with no valid saved state is seeded from its own sample 0
        if (saved_valid_q[{p4_beat_q.pair, 1'(k)}]) begin
          p5_start_q[k] <= saved_data[k*STATE_W+:STATE_W];
        end else begin
          p5_start_q[k] <= '{env: scaled, mode: REPAIR_NORMAL, burst: '0, trail: TRAIL_NONE};
        end
      end
    end
  end

  // ENVELOPE LOOP
  logic                fire;
  repair_state_t [1:0] state_q;
  repair_state_t [1:0] state_now;
  repair_state_t [1:0] state_next;
  logic          [1:0] zero;
  logic          [1:0] run_start;

  assign fire = advance_i && p5_valid_q;

  for (genvar k = 0; k < 2; k++) begin : g_lane
    env_sum_t a;
    env_sum_t b;
    env_sum_t c;
    env_sum_t save;
    env_sum_t majority;
    /* verilator lint_off UNUSEDSIGNAL */
    env_sum_t update;  // the low four bits fall away in the shift
    /* verilator lint_on UNUSEDSIGNAL */
    logic hit;
    logic room;

    assign state_now[k] = p5_first_q ? p5_start_q[k] : state_q[k];

    // 15 * H + t as 16 * H + ~H + t + 1, one carry-save row and one adder
    assign a = {state_now[k].env, 4'b0000};
    assign b = ~env_sum_t'(state_now[k].env);
    assign c = env_sum_t'(p5_scaled_q[k]);
    assign save = a ^ b ^ c;
    assign majority = (a & b) | (a & c) | (b & c);
    assign update = save + ((majority << 1) | env_sum_t'(1));

    assign hit = env_t'({p5_mag_q[k], 4'b0000}) > state_now[k].env;
    assign room = state_now[k].burst < p5_max_burst_q;
    assign zero[k] = p5_en_q && hit && room && state_now[k].mode != REPAIR_TRACK;
    assign run_start[k] = zero[k] && state_now[k].mode != REPAIR_BURST;

    always_comb begin
      state_next[k] = state_now[k];
      if (zero[k]) begin
        state_next[k].mode  = REPAIR_BURST;
        state_next[k].burst = state_now[k].burst + 1'b1;
        state_next[k].trail = REPAIR_POS_W'(1);
      end else begin
        state_next[k].env = update[ENV_SUM_W-1:4];
        state_next[k].mode = hit ? REPAIR_TRACK : REPAIR_NORMAL;
        state_next[k].burst = '0;
        state_next[k].trail = (state_now[k].trail >= TRAIL_NONE) ? TRAIL_NONE :
            state_now[k].trail + 1'b1;
      end
    end

    assign out_trail_o[k] = p5_en_q ? state_now[k].trail : TRAIL_NONE;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else if (fire) begin
      state_q <= state_next;
    end
  end

  assign out_valid_o = p5_valid_q;
  assign out_o = p5_beat_q;
  assign out_first_o = p5_first_q;
  assign out_last_o = p5_last_q;
  assign out_zero_o = zero;

  // SAVED STATE
  // The state of a channel is written after its sample N - 1 and read before
  // its next sample 0, at least (NUM_PAIRS - 1) * N beats later, so the two
  // never meet on one address.
  logic state_wr_en;

  assign state_wr_en = fire && p5_last_q;

  sgr_ram_1r1w #(
    .WIDTH(2 * STATE_W),
    .DEPTH(NUM_PAIRS)
  ) u_state (
    .clk_i    (clk_i),
    .rd_en_i  (state_rd_en),
    .rd_addr_i(in_i.pair),
    .rd_data_o(saved_data),
    .wr_en_i  (state_wr_en),
    .wr_addr_i(p5_beat_q.pair),
    .wr_data_i(state_next)
  );

  // A chirp with repair_en at 0 leaves its channels not valid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saved_valid_q <= '0;
    end else if (state_wr_en) begin
      saved_valid_q[{p5_beat_q.pair, 1'b0}] <= p5_en_q;
      saved_valid_q[{p5_beat_q.pair, 1'b1}] <= p5_en_q;
    end
  end

  // FRAME COUNTS
  // A frame's counts start again with its first decided sample, so a frame
  // aborted before its last chirp leaves nothing behind.
  logic                        tally_valid_q;
  logic                        tally_end_q;
  logic          [FRAME_W-1:0] tally_frame_q;
  logic                        tally_slot_q;
  logic          [        1:0] tally_runs_q;
  logic          [        1:0] tally_zeroed_q;
  logic                        acc_live_q;
  logic          [FRAME_W-1:0] acc_frame_q;
  logic                        acc_slot_q;
  logic          [COUNT_W-1:0] acc_runs_q;
  logic          [COUNT_W-1:0] acc_zeroed_q;
  logic                        acc_same;
  logic          [COUNT_W-1:0] runs_sum;
  logic          [COUNT_W-1:0] zeroed_sum;
  logic                        result_valid_q;
  repair_count_t               result_q;

  assign acc_same   = acc_live_q && acc_frame_q == tally_frame_q && acc_slot_q == tally_slot_q;
  assign runs_sum   = sat_add(acc_same ? acc_runs_q : '0, tally_runs_q);
  assign zeroed_sum = sat_add(acc_same ? acc_zeroed_q : '0, tally_zeroed_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tally_valid_q <= 1'b0;
      tally_end_q <= 1'b0;
      tally_frame_q <= '0;
      tally_slot_q <= 1'b0;
      tally_runs_q <= '0;
      tally_zeroed_q <= '0;
      acc_live_q <= 1'b0;
      acc_frame_q <= '0;
      acc_slot_q <= 1'b0;
      acc_runs_q <= '0;
      acc_zeroed_q <= '0;
      result_valid_q <= 1'b0;
      result_q <= '0;
    end else begin
      tally_valid_q <= fire;
      if (fire) begin
        tally_end_q <= p5_beat_q.last && p5_beat_q.desc.last_chirp;
        tally_frame_q <= p5_beat_q.desc.frame;
        tally_slot_q <= p5_beat_q.desc.slot;
        tally_runs_q <= 2'(run_start[0]) + 2'(run_start[1]);
        tally_zeroed_q <= 2'(zero[0]) + 2'(zero[1]);
      end
      result_valid_q <= 1'b0;
      if (tally_valid_q) begin
        acc_live_q   <= !tally_end_q;
        acc_frame_q  <= tally_frame_q;
        acc_slot_q   <= tally_slot_q;
        acc_runs_q   <= runs_sum;
        acc_zeroed_q <= zeroed_sum;
        if (tally_end_q) begin
          result_valid_q <= 1'b1;
          result_q <= '{
              frame: tally_frame_q,
              slot: tally_slot_q,
              runs: runs_sum,
              zeroed: zeroed_sum
          };
        end
      end
    end
  end

  assign count_valid_o = result_valid_q;
  assign count_o = result_q;

  // CHECKS
  `SGR_ASSERT_INIT(pairs_legal, NUM_PAIRS >= 2)
  `SGR_ASSERT(state_no_clash, !(state_rd_en && state_wr_en && in_i.pair == p5_beat_q.pair))
  `SGR_ASSERT(zero_needs_burst_room, fire && zero != '0 |-> p5_max_burst_q != '0)
  `SGR_COVER(burst_across_chirp, fire && p5_first_q && zero[0] && !run_start[0])
  `SGR_COVER(trail_across_chirp, fire && p5_first_q && !zero[0] && state_now[0].trail <= 3)
  `SGR_COVER(
      burst_limit_reached,
      fire && state_now[0].mode == REPAIR_BURST && !zero[0] && state_next[0].mode == REPAIR_TRACK)
  `SGR_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `SGR_ASSERT_KNOWN(zero_known, out_valid_o ? out_zero_o : 2'b00)

endmodule
