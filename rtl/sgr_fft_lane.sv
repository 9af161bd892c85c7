// Single-path delay-feedback FFT lane of runtime size 2^nlog2_i.
`include "sgr_assert.svh"

module sgr_fft_lane
  import sgr_pkg::*;
#(
  parameter int unsigned MAX_LOG2     = 10,
  parameter int unsigned NUM_CHANNELS = 1,    // channels in lockstep, one handshake
  parameter bit          ONE_PORT     = 1'b0  // long delay lines on one one-port RAM per stage
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  // TRANSFORM SETTINGS, SAMPLED WITH THE FIRST SAMPLE
  input  logic  [     NLOG2_W-1:0] nlog2_i,
  input  logic  [    MAX_LOG2-1:0] scale_i,
  // INPUT, NATURAL ORDER
  input  logic                     in_valid_i,
  output logic                     in_ready_o,
  input  cplx_t [NUM_CHANNELS-1:0] in_data_i,
  input  logic                     in_last_i,
  // OUTPUT, BIT-REVERSED ORDER
  output logic                     out_valid_o,
  input  logic                     out_ready_i,
  output cplx_t [NUM_CHANNELS-1:0] out_data_o,
  output logic  [    MAX_LOG2-1:0] out_index_o,
  output logic                     out_last_o,
  output logic                     ovf_o         // a clip in any channel of the transform
);

  localparam int unsigned MIN_LOG2 = 3;
  localparam int unsigned NUM_R22 = MAX_LOG2 / 2;
  localparam int unsigned NUM_STAGES = NUM_R22 + 1;  // radix-2^2 stages and the trailing radix-2
  localparam int unsigned SCALE_W = 2 * NUM_R22 + 1;  // one bit per butterfly
  localparam int unsigned FLIGHT_W = MAX_LOG2 + 3;
  localparam int unsigned FIFO_DEPTH = 2;

  typedef cplx_t [NUM_CHANNELS-1:0] samples_t;
  typedef logic [NUM_CHANNELS-1:0] flags_t;

  typedef struct packed {
    samples_t data;
    logic [MAX_LOG2-1:0] index;
    logic last;
    logic ovf;
  } out_entry_t;

  function automatic logic [MAX_LOG2-1:0] size_mask(logic [NLOG2_W-1:0] nlog2);
    return MAX_LOG2'((1 << nlog2) - 1);
  endfunction

  // Butterfly 2k + h of the lane runs stage 2(k - skip) + h of the transform,
  // and the trailing radix-2 runs the last stage.
  function automatic logic [SCALE_W-1:0] map_scale(logic [MAX_LOG2-1:0] scale,
                                                   logic [NLOG2_W-1:0] nlog2);
    logic [SCALE_W-1:0] mapped;
    int unsigned skip;
    skip = (MAX_LOG2 - 32'(nlog2)) >> 1;
    mapped = SCALE_W'(scale) << (2 * skip);
    mapped[SCALE_W-1] = scale[nlog2-1];
    return mapped;
  endfunction

  // INPUT REGISTER
  logic in_valid_q;
  samples_t in_data_q;
  logic [MAX_LOG2-1:0] in_pos_q;  // position of the next accepted sample
  logic [MAX_LOG2-1:0] in_mask;
  logic [NLOG2_W-1:0] nlog2_q;
  logic [SCALE_W-1:0] scale_q;
  logic [FLIGHT_W-1:0] flight_q;  // valid samples inside the stages
  logic live_q;  // out of reset
  logic starting;
  logic resize;
  logic accept;
  logic en;
  logic fifo_ready;
  logic push;

  // Between transforms the lane feeds fill samples while valid ones are still
  // inside, so the last transform of a stream drains without help. A new size
  // waits until the stages are empty.
  assign starting = (in_pos_q == '0);
  assign resize = starting && (nlog2_i != nlog2_q) && (in_valid_q || flight_q != '0);
  assign en = fifo_ready && (in_valid_q || (starting && flight_q != '0));
  assign in_ready_o = live_q && (!in_valid_q || en) && !resize;
  assign accept = in_valid_i && in_ready_o;
  assign in_mask = starting ? size_mask(nlog2_i) : size_mask(nlog2_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      in_valid_q <= 1'b0;
      in_pos_q <= '0;
      nlog2_q <= NLOG2_W'(MAX_LOG2);
      scale_q <= '0;
      flight_q <= '0;
    end else begin
      live_q <= 1'b1;
      if (accept) begin
        in_valid_q <= 1'b1;
        in_pos_q   <= (in_pos_q + MAX_LOG2'(1)) & in_mask;
        if (starting) begin
          nlog2_q <= nlog2_i;
          scale_q <= map_scale(scale_i, nlog2_i);
        end
      end else if (en) begin
        in_valid_q <= 1'b0;
      end
      flight_q <= flight_q + FLIGHT_W'(en && in_valid_q) - FLIGHT_W'(push);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      in_data_q <= in_data_i;
    end
  end

  // STAGE CONFIGURATION
  // A smaller size skips leading stages, one per factor of four. When the size
  // and MAX_LOG2 differ in parity, every stage runs half its span and the
  // trailing radix-2 takes the last factor of two.
  logic [MAX_LOG2-1:0] mask;
  logic [NUM_STAGES-1:0] active;
  logic half;

  assign mask = size_mask(nlog2_q);
  assign half = nlog2_q[0] != MAX_LOG2[0];

  always_comb begin
    int unsigned skip;
    skip = (MAX_LOG2 - 32'(nlog2_q)) >> 1;
    for (int unsigned k = 0; k < NUM_R22; k++) begin
      active[k] = (k >= skip) && (MAX_LOG2 - 2 * k - 32'(half) >= 2);
    end
    active[NUM_R22] = nlog2_q[0];
  end

  // STAGES
  logic                   stage_valid[NUM_STAGES+1];
  samples_t               stage_data [NUM_STAGES+1];
  flags_t                 stage_ovf  [NUM_STAGES+1];
  logic     [SCALE_W-1:0] stage_scale[NUM_STAGES+1];

  assign stage_valid[0] = in_valid_q;
  assign stage_data[0]  = in_data_q;
  assign stage_ovf[0]   = '0;
  assign stage_scale[0] = scale_q;

  for (genvar k = 0; k < NUM_STAGES; k++) begin : g_stage
    localparam bit RADIX2 = (k == NUM_R22);

    sgr_fft_stage #(
      .SPAN_LOG2   (RADIX2 ? 1 : MAX_LOG2 - 2 * k),
      .MAX_LOG2    (MAX_LOG2),
      .SCALE_W     (SCALE_W),
      .SCALE_LSB   (2 * k),
      .RADIX2      (RADIX2),
      .NUM_CHANNELS(NUM_CHANNELS),
      .ONE_PORT    (ONE_PORT)
    ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (en),
      .size_mask_i(mask),
      .active_i   (active[k]),
      .half_i     (RADIX2 ? 1'b0 : half),
      .in_valid_i (stage_valid[k]),
      .in_data_i  (stage_data[k]),
      .in_ovf_i   (stage_ovf[k]),
      .in_scale_i (stage_scale[k]),
      .out_valid_o(stage_valid[k+1]),
      .out_data_o (stage_data[k+1]),
      .out_ovf_o  (stage_ovf[k+1]),
      .out_scale_o(stage_scale[k+1])
    );
  end

  // OUTPUT INDEX AND OVERFLOW
  // Each sample carries the clip flags of everything that went into it, and
  // every clip reaches some output, so the flags of a transform's outputs
  // together give its overflow.
  logic final_valid;
  logic [MAX_LOG2-1:0] out_pos;
  logic [MAX_LOG2-1:0] out_pos_q;
  logic out_prev_valid_q;
  logic [MAX_LOG2-1:0] reversed;
  logic ovf_acc;
  logic ovf_acc_q;
  out_entry_t fifo_entry;

  assign final_valid = stage_valid[NUM_STAGES];
  assign out_pos = (final_valid && !out_prev_valid_q) ? '0 : out_pos_q;
  assign ovf_acc = ((out_pos == '0) ? 1'b0 : ovf_acc_q) || (stage_ovf[NUM_STAGES] != '0);
  assign push = en && final_valid;

  always_comb begin
    for (int unsigned b = 0; b < MAX_LOG2; b++) begin
      reversed[b] = out_pos[MAX_LOG2-1-b];
    end
  end

  assign fifo_entry = '{
          data: stage_data[NUM_STAGES],
          index: reversed >> (MAX_LOG2 - 32'(nlog2_q)),
          last: out_pos == mask,
          ovf: ovf_acc
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_pos_q <= '0;
      out_prev_valid_q <= 1'b0;
      ovf_acc_q <= 1'b0;
    end else if (en) begin
      out_pos_q <= (out_pos + MAX_LOG2'(1)) & mask;
      out_prev_valid_q <= final_valid;
      if (final_valid) begin
        ovf_acc_q <= ovf_acc;
      end
    end
  end

  // OUTPUT FIFO
  // Two entries decouple the lane advance from out_ready_i.
  out_entry_t head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;  // not needed, the ready is enough
  /* verilator lint_on UNUSEDSIGNAL */

  sgr_fifo #(
    .WIDTH($bits(out_entry_t)),
    .DEPTH(FIFO_DEPTH)
  ) u_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (push),
    .in_ready_o (fifo_ready),
    .in_data_i  (fifo_entry),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (head),
    .count_o    (fifo_count)
  );

  assign out_data_o  = head.data;
  assign out_index_o = head.index;
  assign out_last_o  = head.last;
  assign ovf_o       = head.ovf;

  // CHECKS
  `SGR_ASSERT_INIT(max_legal, MAX_LOG2 >= MIN_LOG2 && MAX_LOG2 <= 10)
  `SGR_ASSERT_KNOWN(in_ready_known, in_ready_o)
  `SGR_ASSERT_KNOWN(en_known, en)
  `SGR_ASSERT(size_legal,
              in_valid_i && starting |-> 32'(nlog2_i) >= MIN_LOG2 && 32'(nlog2_i) <= MAX_LOG2)
  `SGR_ASSERT(last_at_end, accept |-> in_last_i == (in_pos_q == in_mask))
  `SGR_ASSERT(flight_known, push |-> flight_q != '0)
  `SGR_ASSERT(flight_bound, 32'(flight_q) <= 2 * (1 << MAX_LOG2))
  `SGR_ASSERT(resize_only_empty,
              accept && starting && nlog2_i != nlog2_q |-> !in_valid_q && flight_q == '0)

endmodule
