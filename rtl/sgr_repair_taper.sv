// Lookahead queue and raised-cosine taper gain of the repair unit.
`include "sgr_assert.svh"

module sgr_repair_taper
  import sgr_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  frame_ctx_t [1:0]                    ctx_i,
  input  logic                                advance_i,    // every stage of the unit moves
  // INPUT, ONE DECIDED PAIR
  input  logic                                in_valid_i,
  input  lane_beat_t                          in_i,
  input  logic                                in_first_i,
  input  logic                                in_last_i,
  input  logic       [1:0]                    in_zero_i,
  input  logic       [1:0][ REPAIR_POS_W-1:0] in_trail_i,
  // OUTPUT
  output logic                                out_valid_o,
  output lane_beat_t                          out_o,
  output logic       [1:0][REPAIR_GAIN_W-1:0] out_gain_o
);

  localparam int unsigned DEPTH = REPAIR_TAPER_MAX + 1;  // the decided sample and its lookahead
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned AHEAD = DEPTH - 1;
  localparam logic [REPAIR_POS_W-1:0] POS_NONE = REPAIR_POS_W'(REPAIR_TAPER_MAX + 1);
  localparam logic [REPAIR_GAIN_W-1:0] GAIN_ONE = REPAIR_GAIN_W'(32768);

  typedef logic [REPAIR_POS_W-1:0] pos_t;

  // TAPER LENGTH OF A SLOT
  // The field has room for 63. Lengths past REPAIR_TAPER_MAX are taken as
  // REPAIR_TAPER_MAX, which the lookahead queue can still hold.
  function automatic pos_t taper_of(input frame_ctx_t [1:0] ctx, input logic slot);
    logic [5:0] taper;
    taper = ctx[slot].prof.repair_taper;
    return (32'(taper) > REPAIR_TAPER_MAX) ? pos_t'(REPAIR_TAPER_MAX) : pos_t'(taper);
  endfunction

  // First set bit of a lookahead vector, by a prefix OR so that the depth
  // grows with log2 of AHEAD
  function automatic logic [AHEAD-1:0] first_set(input logic [AHEAD-1:0] bits);
    logic [AHEAD-1:0] seen;
    seen = bits;
    for (int s = 1; s < AHEAD; s = 2 * s) begin
      seen = seen | (seen << s);
    end
    return bits & ~(seen << 1);
  endfunction

  // Distance 1 to AHEAD of a one-hot lookahead bit
  function automatic pos_t distance_of(input logic [AHEAD-1:0] onehot);
    pos_t pos;
    pos = '0;
    for (int i = 0; i < AHEAD; i++) begin
      if (onehot[i]) begin
        pos = pos | pos_t'(i + 1);
      end
    end
    return pos;
  endfunction

  // LOOKAHEAD QUEUE
  // Slot 0 is the oldest sample. Its gain needs the zero flags of the next K
  // samples of its chirp, so it leaves once K samples follow it or the
  // chirp's sample N - 1 has arrived. With K at 0 a sample leaves the cycle
  // after it arrives, so the queue is kept in flops rather than in a RAM
  // whose registered read would add its latency to every chirp.
  logic       [COUNT_W-1:0]                        count_q;
  lane_beat_t [  DEPTH-1:0]                        beat_q;
  logic       [  DEPTH-1:0][1:0][REPAIR_POS_W-1:0] trail_q;
  logic       [  DEPTH-1:0][1:0]                   zero_q;
  logic       [  DEPTH-1:0]                        first_q;
  logic       [  DEPTH-1:0]                        last_q;
  pos_t                                            head_taper;
  logic                                            release_head;
  logic                                            push;
  logic                                            pop;
  logic       [COUNT_W-1:0]                        write_pos;

  assign head_taper = taper_of(ctx_i, beat_q[0].desc.slot);
  assign release_head = count_q != '0 && (32'(count_q) > 32'(head_taper) || last_q != '0);
  assign push = advance_i && in_valid_i;
  assign pop = advance_i && release_head;
  assign write_pos = pop ? count_q - 1'b1 : count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      zero_q  <= '0;
      first_q <= '0;
      last_q  <= '0;
    end else begin
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
      // Flags of empty slots stay 0, so the searches below need no mask
      for (int i = 0; i < DEPTH; i++) begin
        if (push && COUNT_W'(i) == write_pos) begin
          zero_q[i]  <= in_zero_i;
          first_q[i] <= in_first_i;
          last_q[i]  <= in_last_i;
        end else if (pop) begin
          zero_q[i]  <= (i + 1 < DEPTH) ? zero_q[i+1] : '0;
          first_q[i] <= (i + 1 < DEPTH) ? first_q[i+1] : 1'b0;
          last_q[i]  <= (i + 1 < DEPTH) ? last_q[i+1] : 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (push && COUNT_W'(i) == write_pos) begin
        beat_q[i]  <= in_i;
        trail_q[i] <= in_trail_i;
      end else if (pop && i + 1 < DEPTH) begin
        beat_q[i]  <= beat_q[i+1];
        trail_q[i] <= trail_q[i+1];
      end
    end
  end

  // LEADING DISTANCE AND TAPER POSITION
  // The nearest zeroed sample ahead is the first of its run. A first flag
  // ahead starts another chirp of the channel pair, which the leading taper
  // does not reach. The gain falls with the distance to a run, so the nearer
  // of the two runs around a sample gives the smaller gain.
  logic             t1_valid_q;
  lane_beat_t       t1_beat_q;
  logic       [1:0] t1_zero_q;
  logic       [1:0] t1_taper_on_q;
  pos_t             t1_taper_q;
  pos_t       [1:0] t1_pos_q;
  logic       [1:0] lead_on;
  pos_t       [1:0] lead_pos;
  pos_t       [1:0] near_pos;

  for (genvar k = 0; k < 2; k++) begin : g_lead
    logic [AHEAD-1:0] stop;
    logic [AHEAD-1:0] zero_ahead;
    logic [AHEAD-1:0] nearest;

    for (genvar i = 0; i < AHEAD; i++) begin : g_bit
      assign stop[i] = zero_q[i+1][k] || first_q[i+1];
      assign zero_ahead[i] = zero_q[i+1][k] && !first_q[i+1];
    end

    assign nearest = first_set(stop);
    assign lead_on[k] = (nearest & zero_ahead) != '0;
    assign lead_pos[k] = lead_on[k] ? distance_of(nearest) : POS_NONE;
    assign near_pos[k] = (lead_pos[k] < trail_q[0][k]) ? lead_pos[k] : trail_q[0][k];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
    end else if (advance_i) begin
      t1_valid_q <= pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      t1_beat_q  <= beat_q[0];
      t1_zero_q  <= zero_q[0];
      t1_taper_q <= head_taper;
      t1_pos_q   <= near_pos;
      for (int k = 0; k < 2; k++) begin
        t1_taper_on_q[k] <= near_pos[k] <= head_taper;
      end
    end
  end

  // GAIN TABLE
  logic                                t2_valid_q;
  lane_beat_t                          t2_beat_q;
  logic       [1:0]                    t2_zero_q;
  logic       [1:0]                    t2_taper_on_q;
  logic       [1:0][REPAIR_GAIN_W-1:0] t2_table;

  for (genvar k = 0; k < 2; k++) begin : g_table
    sgr_repair_taper_rom u_rom (
      .clk_i     (clk_i),
      .en_i      (advance_i),
      .taper_i   (t1_taper_q),
      .distance_i(t1_pos_q[k]),
      .gain_o    (t2_table[k])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_valid_q <= 1'b0;
    end else if (advance_i) begin
      t2_valid_q <= t1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      t2_beat_q     <= t1_beat_q;
      t2_zero_q     <= t1_zero_q;
      t2_taper_on_q <= t1_taper_on_q;
    end
  end

  assign out_valid_o = t2_valid_q;
  assign out_o = t2_beat_q;

  for (genvar k = 0; k < 2; k++) begin : g_gain
    assign out_gain_o[k] = t2_zero_q[k] ? '0 : t2_taper_on_q[k] ? t2_table[k] : GAIN_ONE;
  end

  // CHECKS
  `SGR_ASSERT_INIT(queue_fits_taper, DEPTH == REPAIR_TAPER_MAX + 1 && AHEAD <= 63)
  `SGR_ASSERT(queue_no_overflow, push && !pop |-> 32'(count_q) < DEPTH)
  `SGR_ASSERT(queue_no_underflow, pop |-> count_q != '0)
  `SGR_ASSERT(
      taper_in_table,
      t1_valid_q && t1_taper_on_q != '0 |-> t1_taper_q >= pos_t'(1) && 32'(t1_taper_q) <= REPAIR_TAPER_MAX)
  `SGR_ASSERT_KNOWN(out_valid_known, out_valid_o)

endmodule
