// DC removal, interference repair and range window.
`include "sgr_assert.svh"

module sgr_repair
  import sgr_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,
  /* verilator lint_off UNUSEDSIGNAL */
  input  frame_ctx_t    [        1:0] ctx_i,                 // range window bank and repair fields
  /* verilator lint_on UNUSEDSIGNAL */
  // INPUT
  input  logic                        in_valid_i,
  output logic                        in_ready_o,
  input  pair_beat_t                  in_i,
  // OUTPUT
  output logic                        out_valid_o,
  input  logic                        out_ready_i,
  output lane_beat_t                  out_o,
  // RANGE WINDOW TABLE
  output logic                        rwin_rd_en_o,
  output logic                        rwin_bank_o,
  output logic          [RANGE_W-1:0] rwin_addr_o,
  input  logic          [       15:0] rwin_data_i,
  // FRAME COUNTS
  output logic                        repair_count_valid_o,
  output repair_count_t               repair_count_o
);

  localparam int unsigned PROD_W = 2 * SAMPLE_W + 1;  // signed sample times unsigned coefficient
  localparam int unsigned WIN_SHIFT = 15;

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [SUM_W:0] wide_sum_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  typedef struct packed {
    chirp_desc_t        desc;
    logic [PAIR_W-1:0]  pair;
    logic [RANGE_W-1:0] index;
    logic               last;
  } meta_t;

  // ARITHMETIC
  function automatic sample_t sat16(input logic signed [PROD_W-1:0] x);
    if (x > PROD_W'(32767)) begin
      return 16'sh7fff;
    end else if (x < -PROD_W'(32768)) begin
      return 16'sh8000;
    end
    return sample_t'(x);
  endfunction

  function automatic logic clips16(input logic signed [PROD_W-1:0] x);
    return x > PROD_W'(32767) || x < -PROD_W'(32768);
  endfunction

  // Convergent rounding of sum / 2^shift, shift 1 or more. The mean of N
  // samples always fits in 16 bits, so the upper bits are dropped.
  function automatic sample_t round_sum(input logic signed [SUM_W-1:0] sum,
                                        input logic [NLOG2_W-1:0] shift);
    wide_sum_t x;
    wide_sum_t odd;
    wide_sum_t half;
    x = wide_sum_t'(sum);
    odd = (x >>> shift) & wide_sum_t'(1);
    half = (wide_sum_t'(1) <<< (shift - 1'b1)) - wide_sum_t'(1);
    return sample_t'((x + half + odd) >>> shift);
  endfunction

  function automatic logic signed [PROD_W-1:0] round_prod(input prod_t x);
    prod_t odd;
    odd = (x >>> WIN_SHIFT) & prod_t'(1);
    return (x + prod_t'((1 << (WIN_SHIFT - 1)) - 1) + odd) >>> WIN_SHIFT;
  endfunction

  // PIPELINE CONTROL
  // Every stage moves together. The output skid register makes the stall
  // signal a flop, so in_ready_o does not depend on out_ready_i.
  logic advance;
  logic p1_valid_q;
  logic p2_valid_q;
  logic p3_valid_q;
  logic p4_valid_q;
  logic p5_valid_q;
  logic p6_valid_q;
  logic p7_valid_q;
  logic detect_valid;
  logic taper_valid;

  assign in_ready_o = advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p4_valid_q <= 1'b0;
      p5_valid_q <= 1'b0;
      p6_valid_q <= 1'b0;
      p7_valid_q <= 1'b0;
    end else if (advance) begin
      p1_valid_q <= in_valid_i;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
      p4_valid_q <= taper_valid;
      p5_valid_q <= p4_valid_q;
      p6_valid_q <= p5_valid_q;
      p7_valid_q <= p6_valid_q;
    end
  end

  // INPUT REGISTER
  meta_t                  p1_meta_q;
  cplx_t [1:0]            p1_x_q;
  logic  [1:0][SUM_W-1:0] p1_sum_i_q;
  logic  [1:0][SUM_W-1:0] p1_sum_q_q;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      p1_meta_q.desc <= in_i.desc;
      p1_meta_q.pair <= in_i.pair;
      p1_meta_q.index <= in_i.index;
      p1_meta_q.last <= in_i.last;
      p1_x_q <= in_i.sample;
      p1_sum_i_q <= in_i.sum_i;
      p1_sum_q_q <= in_i.sum_q;
    end
  end

  // DC ESTIMATE
  meta_t       p2_meta_q;
  cplx_t [1:0] p2_x_q;
  cplx_t [1:0] p2_dc_q;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      p2_meta_q <= p1_meta_q;
      p2_x_q <= p1_x_q;
      for (int k = 0; k < 2; k++) begin
        p2_dc_q[k].i <= round_sum(p1_sum_i_q[k], p1_meta_q.desc.n_log2);
        p2_dc_q[k].q <= round_sum(p1_sum_q_q[k], p1_meta_q.desc.n_log2);
      end
    end
  end

  // DC REMOVAL
  // A clip here goes straight into the beat's range_overflow.
  lane_beat_t p3_beat_q;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      logic clip;
      clip = 1'b0;
      p3_beat_q.desc  <= p2_meta_q.desc;
      p3_beat_q.pair  <= p2_meta_q.pair;
      p3_beat_q.index <= p2_meta_q.index;
      p3_beat_q.last  <= p2_meta_q.last;
      for (int k = 0; k < 2; k++) begin
        logic signed [PROD_W-1:0] di;
        logic signed [PROD_W-1:0] dq;
        di = PROD_W'(p2_x_q[k].i) - PROD_W'(p2_dc_q[k].i);
        dq = PROD_W'(p2_x_q[k].q) - PROD_W'(p2_dc_q[k].q);
        p3_beat_q.sample[k].i <= sat16(di);
        p3_beat_q.sample[k].q <= sat16(dq);
        clip = clip | clips16(di) | clips16(dq);
      end
      p3_beat_q.desc.err.range_overflow <= p2_meta_q.desc.err.range_overflow || clip;
    end
  end

  // INTERFERENCE REPAIR
  // The detector decides each sample and the taper queue holds it until the
  // zero flags of the next repair_taper samples of its chirp are known.
  lane_beat_t                             detect_beat;
  logic                                   detect_first;
  logic                                   detect_last;
  logic          [1:0]                    detect_zero;
  logic          [1:0][ REPAIR_POS_W-1:0] detect_trail;
  logic                                   count_ready;
  repair_count_t                          count_ready_data;
  lane_beat_t                             taper_beat;
  logic          [1:0][REPAIR_GAIN_W-1:0] taper_gain;

  sgr_repair_detect u_detect (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ctx_i        (ctx_i),
    .advance_i    (advance),
    .in_valid_i   (p3_valid_q),
    .in_i         (p3_beat_q),
    .out_valid_o  (detect_valid),
    .out_o        (detect_beat),
    .out_first_o  (detect_first),
    .out_last_o   (detect_last),
    .out_zero_o   (detect_zero),
    .out_trail_o  (detect_trail),
    .count_valid_o(count_ready),
    .count_o      (count_ready_data)
  );

  sgr_repair_taper u_taper (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .ctx_i      (ctx_i),
    .advance_i  (advance),
    .in_valid_i (detect_valid),
    .in_i       (detect_beat),
    .in_first_i (detect_first),
    .in_last_i  (detect_last),
    .in_zero_i  (detect_zero),
    .in_trail_i (detect_trail),
    .out_valid_o(taper_valid),
    .out_o      (taper_beat),
    .out_gain_o (taper_gain)
  );

  // REPAIR GAIN
  // r = round(y * g, 15) cannot clip, because g is at most 32768.
  lane_beat_t       p4_beat_q;
  prod_t      [1:0] p4_prod_i_q;
  prod_t      [1:0] p4_prod_q_q;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      p4_beat_q <= taper_beat;
      for (int k = 0; k < 2; k++) begin
        p4_prod_i_q[k] <= PROD_W'(taper_beat.sample[k].i) * $signed({1'b0, taper_gain[k]});
        p4_prod_q_q[k] <= PROD_W'(taper_beat.sample[k].q) * $signed({1'b0, taper_gain[k]});
      end
    end
  end

  // WINDOW READ
  // The read is issued as a sample enters p4, and its data is kept in case
  // the pipeline stalls before p5 takes it.
  logic              p4_fresh_q;  // table data of the p4 sample is on rwin_data_i
  logic       [15:0] p4_w_hold_q;
  logic       [15:0] p4_w;
  lane_beat_t        p5_beat_q;
  logic       [15:0] p5_w_q;

  assign rwin_rd_en_o = advance && taper_valid;
  assign rwin_addr_o = taper_beat.index;
  assign rwin_bank_o = ctx_i[taper_beat.desc.slot].prof.rwin_bank;
  assign p4_w = p4_fresh_q ? rwin_data_i : p4_w_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p4_fresh_q <= 1'b0;
    end else begin
      p4_fresh_q <= rwin_rd_en_o;
    end
  end

  always_ff @(posedge clk_i) begin
    p4_w_hold_q <= p4_w;
    if (advance) begin
      p5_beat_q <= p4_beat_q;
      p5_w_q <= p4_w;
      for (int k = 0; k < 2; k++) begin
        p5_beat_q.sample[k].i <= sample_t'(round_prod(p4_prod_i_q[k]));
        p5_beat_q.sample[k].q <= sample_t'(round_prod(p4_prod_q_q[k]));
      end
    end
  end

  // WINDOW MULTIPLY
  lane_beat_t       p6_beat_q;
  prod_t      [1:0] p6_prod_i_q;
  prod_t      [1:0] p6_prod_q_q;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      p6_beat_q <= p5_beat_q;
      for (int k = 0; k < 2; k++) begin
        p6_prod_i_q[k] <= PROD_W'(p5_beat_q.sample[k].i) * $signed({1'b0, p5_w_q});
        p6_prod_q_q[k] <= PROD_W'(p5_beat_q.sample[k].q) * $signed({1'b0, p5_w_q});
      end
    end
  end

  // ROUNDING AND SATURATION
  lane_beat_t p7_beat_q;
  logic       p7_clip_q;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      logic clip;
      clip = 1'b0;
      p7_beat_q <= p6_beat_q;
      for (int k = 0; k < 2; k++) begin
        logic signed [PROD_W-1:0] ri;
        logic signed [PROD_W-1:0] rq;
        ri = round_prod(p6_prod_i_q[k]);
        rq = round_prod(p6_prod_q_q[k]);
        p7_beat_q.sample[k].i <= sat16(ri);
        p7_beat_q.sample[k].q <= sat16(rq);
        clip = clip | clips16(ri) | clips16(rq);
      end
      p7_clip_q <= clip;
    end
  end

  // OUTPUT
  // range_overflow is sticky over the chirp, so the last beat carries every
  // clip of all pairs.
  logic       sticky_q;
  lane_beat_t p7_beat;
  logic       skid_ready;

  always_comb begin
    p7_beat = p7_beat_q;
    p7_beat.desc.err.range_overflow = p7_beat_q.desc.err.range_overflow || p7_clip_q || sticky_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sticky_q <= 1'b0;
    end else if (advance && p7_valid_q) begin
      sticky_q <= p7_beat_q.last ? 1'b0 : p7_beat.desc.err.range_overflow;
    end
  end

  assign advance = skid_ready;

  sgr_skid #(
    .WIDTH($bits(lane_beat_t))
  ) u_out (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (p7_valid_q),
    .in_ready_o (skid_ready),
    .in_data_i  (p7_beat),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_o)
  );

  // FRAME COUNTS
  // The counts are final once the detector has decided the frame's last
  // sample, and are given when that sample leaves the unit.
  logic          count_held_q;
  repair_count_t count_held_data_q;
  logic          frame_leaves;
  logic          count_valid_q;
  repair_count_t count_q;

  assign frame_leaves = out_valid_o && out_ready_i && out_o.last && out_o.desc.last_chirp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_held_q <= 1'b0;
      count_held_data_q <= '0;
      count_valid_q <= 1'b0;
      count_q <= '0;
    end else begin
      if (count_ready) begin
        count_held_q <= 1'b1;
        count_held_data_q <= count_ready_data;
      end else if (frame_leaves) begin
        count_held_q <= 1'b0;
      end
      count_valid_q <= frame_leaves;
      if (frame_leaves) begin
        count_q <= count_held_data_q;
      end
    end
  end

  assign repair_count_valid_o = count_valid_q;
  assign repair_count_o = count_q;

  // CHECKS
  `SGR_ASSERT(in_held, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_i.sample) && $stable
                       (in_i.index) && $stable(in_i.pair))
  `SGR_ASSERT(out_held, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o))
  `SGR_ASSERT(window_read_once, rwin_rd_en_o |=> p4_valid_q)
  `SGR_ASSERT(counts_before_frame_leaves, frame_leaves |-> count_held_q)
  `SGR_ASSERT(counts_taken_in_order, count_ready |-> !count_held_q || frame_leaves)
  `SGR_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `SGR_ASSERT_KNOWN(in_ready_known, in_ready_o)

endmodule
