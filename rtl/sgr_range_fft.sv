// Two-lane range FFT, 128 to RANGE_MAX points.
`include "sgr_assert.svh"

module sgr_range_fft
  import sgr_pkg::*;
(
  input  logic             clk_i,
  input  logic             rst_ni,
  input  frame_ctx_t [1:0] ctx_i,
  // INPUT
  input  logic             in_valid_i,
  output logic             in_ready_o,
  input  lane_beat_t       in_i,
  // OUTPUT, BIT-REVERSED ORDER
  output logic             out_valid_o,
  input  logic             out_ready_i,
  output bin_beat_t        out_o
);

  localparam int unsigned MAX_LOG2 = RANGE_W;
  localparam int unsigned NUM_LANES = 2;  // channels 2j and 2j + 1
  localparam int unsigned SIDE_DEPTH = 4;

  typedef struct packed {
    chirp_desc_t desc;
    logic [PAIR_W-1:0] pair;
    logic last;  // last transform of the chirp
  } side_t;

  // INPUT
  logic [MAX_LOG2-1:0] scale;
  logic [MAX_LOG2-1:0] last_index;
  logic transform_last;
  logic lane_in_valid;
  logic side_ready;
  logic lane_in_ready;
  logic in_fire;

  assign scale = MAX_LOG2'(ctx_i[in_i.desc.slot].prof.range_scale);
  assign last_index = MAX_LOG2'((1 << in_i.desc.n_log2) - 1);
  assign transform_last = (in_i.index == last_index);
  assign lane_in_valid = in_valid_i && side_ready;
  assign in_ready_o = lane_in_ready && side_ready;
  assign in_fire = in_valid_i && in_ready_o;

  // LANES
  // The two lanes share their control and handshakes, so every delay line of
  // 128 words or more holds both lanes in one one-port RAM.
  logic lane_out_valid;
  cplx_t [NUM_LANES-1:0] lane_out_data;
  logic [MAX_LOG2-1:0] lane_out_index;
  logic lane_out_last;
  logic lane_ovf;
  logic out_ready;

  sgr_fft_lane #(
    .MAX_LOG2    (MAX_LOG2),
    .NUM_CHANNELS(NUM_LANES),
    .ONE_PORT    (1'b1)
  ) u_lanes (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .nlog2_i    (in_i.desc.n_log2),
    .scale_i    (scale),
    .in_valid_i (lane_in_valid),
    .in_ready_o (lane_in_ready),
    .in_data_i  (in_i.sample),
    .in_last_i  (transform_last),
    .out_valid_o(lane_out_valid),
    .out_ready_i(out_ready),
    .out_data_o (lane_out_data),
    .out_index_o(lane_out_index),
    .out_last_o (lane_out_last),
    .ovf_o      (lane_ovf)
  );

  // TRANSFORM DESCRIPTORS
  // The descriptor of a channel pair is taken from its last beat, which
  // carries the final error flags of the chirp.
  side_t side_in;
  side_t side_head;
  logic side_valid;
  logic side_pop;
  logic out_valid;
  logic out_fire;
  bin_beat_t out_beat;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(SIDE_DEPTH+1)-1:0] side_count;  // not needed, the ready is enough
  /* verilator lint_on UNUSEDSIGNAL */

  assign side_in  = '{desc: in_i.desc, pair: in_i.pair, last: in_i.last};
  assign out_fire = out_valid && out_ready;
  assign side_pop = out_fire && lane_out_last;

  sgr_fifo #(
    .WIDTH($bits(side_t)),
    .DEPTH(SIDE_DEPTH)
  ) u_side (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_fire && transform_last),
    .in_ready_o (side_ready),
    .in_data_i  (side_in),
    .out_valid_o(side_valid),
    .out_ready_i(side_pop),
    .out_data_o (side_head),
    .count_o    (side_count)
  );

  // CHIRP OVERFLOW
  logic transform_ovf;
  logic chirp_ovf_q;  // clips of the earlier pairs of this chirp
  logic chirp_end;

  assign transform_ovf = lane_ovf;
  assign chirp_end = lane_out_last && side_head.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chirp_ovf_q <= 1'b0;
    end else if (side_pop) begin
      chirp_ovf_q <= side_head.last ? 1'b0 : (chirp_ovf_q || transform_ovf);
    end
  end

  // OUTPUT
  always_comb begin
    out_beat.desc = side_head.desc;
    out_beat.pair = side_head.pair;
    out_beat.bin = lane_out_index;
    out_beat.last = chirp_end;
    out_beat.sample = lane_out_data;
    if (chirp_end && (chirp_ovf_q || transform_ovf)) begin
      out_beat.desc.err.range_overflow = 1'b1;
    end
  end

  assign out_valid = lane_out_valid;

  // OUTPUT REGISTER
  // Bins leave through a register slice, so the paths into the cube writer's
  // tile RAMs start at a flop and not behind the lane FIFO's read multiplexer.
  sgr_skid #(
    .WIDTH($bits(bin_beat_t))
  ) u_out (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (out_valid),
    .in_ready_o (out_ready),
    .in_data_i  (out_beat),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_o)
  );

  // CHECKS
  `SGR_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `SGR_ASSERT_KNOWN(in_ready_known, in_ready_o)
  `SGR_ASSERT(descriptor_present, out_valid |-> side_valid)
  `SGR_ASSERT(size_legal, in_valid_i |-> 32'(in_i.desc.n_log2) >= $clog2(RANGE_MIN)
                          && 32'(in_i.desc.n_log2) <= MAX_LOG2)
  `SGR_ASSERT(out_held, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o))

endmodule
