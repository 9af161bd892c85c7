// Pipelined complex multiplier with convergent rounding and saturation.
`include "sgr_assert.svh"

module sgr_cmul
  import sgr_pkg::*;
#(
  parameter  int unsigned SHIFT   = 14,
  localparam int unsigned LATENCY = 3
) (
  input  logic  clk_i,
  input  logic  rst_ni,
  input  logic  en_i,    // pipeline advance
  input  cplx_t a_i,
  input  cplx_t b_i,
  output cplx_t p_o,
  output logic  ovf_o    // a component of p_o clipped
);

  localparam int unsigned PRODUCT_W = 2 * SAMPLE_W;
  localparam int unsigned EXACT_W = PRODUCT_W + 1;
  localparam int unsigned ROUND_W = EXACT_W + 1;
  localparam int unsigned SCALED_W = ROUND_W - SHIFT;

  // PRODUCTS
  logic signed [PRODUCT_W-1:0] ii_q;
  logic signed [PRODUCT_W-1:0] qq_q;
  logic signed [PRODUCT_W-1:0] iq_q;
  logic signed [PRODUCT_W-1:0] qi_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      ii_q <= a_i.i * b_i.i;
      qq_q <= a_i.q * b_i.q;
      iq_q <= a_i.i * b_i.q;
      qi_q <= a_i.q * b_i.i;
    end
  end

  // SUMS
  logic signed [EXACT_W-1:0] re_q;
  logic signed [EXACT_W-1:0] im_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      re_q <= EXACT_W'(ii_q) - EXACT_W'(qq_q);
      im_q <= EXACT_W'(iq_q) + EXACT_W'(qi_q);
    end
  end

  // ROUND HALF TO EVEN AND SATURATE
  function automatic logic signed [SCALED_W-1:0] round_even(logic signed [EXACT_W-1:0] value);
    logic signed [ROUND_W-1:0] wide;
    logic signed [ROUND_W-1:0] bias;
    wide = ROUND_W'(value);
    bias = ROUND_W'((1 << (SHIFT - 1)) - 1) + ROUND_W'(wide[SHIFT]);
    return SCALED_W'((wide + bias) >>> SHIFT);
  endfunction

  localparam logic signed [SCALED_W-1:0] SAT_MAX = SCALED_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [SCALED_W-1:0] SAT_MIN = -SAT_MAX - SCALED_W'(1);

  logic signed [SCALED_W-1:0] re_scaled;
  logic signed [SCALED_W-1:0] im_scaled;
  logic re_clip;
  logic im_clip;
  cplx_t p_d;
  cplx_t p_q;
  logic ovf_q;

  assign re_scaled = round_even(re_q);
  assign im_scaled = round_even(im_q);
  assign re_clip   = (re_scaled > SAT_MAX) || (re_scaled < SAT_MIN);
  assign im_clip   = (im_scaled > SAT_MAX) || (im_scaled < SAT_MIN);

  always_comb begin
    p_d.i = SAMPLE_W'(re_scaled);
    p_d.q = SAMPLE_W'(im_scaled);
    if (re_scaled > SAT_MAX) begin
      p_d.i = SAMPLE_W'(SAT_MAX);
    end else if (re_scaled < SAT_MIN) begin
      p_d.i = SAMPLE_W'(SAT_MIN);
    end
    if (im_scaled > SAT_MAX) begin
      p_d.q = SAMPLE_W'(SAT_MAX);
    end else if (im_scaled < SAT_MIN) begin
      p_d.q = SAMPLE_W'(SAT_MIN);
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      p_q <= p_d;
    end
  end

  // The flag is reset so that it is known before the first result arrives.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovf_q <= 1'b0;
    end else if (en_i) begin
      ovf_q <= re_clip || im_clip;
    end
  end

  assign p_o   = p_q;
  assign ovf_o = ovf_q;

  // CHECKS
  function automatic logic at_rail(logic signed [SAMPLE_W-1:0] value);
    return value == SAMPLE_W'(SAT_MAX) || value == SAMPLE_W'(SAT_MIN);
  endfunction

  `SGR_ASSERT_INIT(shift_legal, SHIFT >= 1 && SHIFT <= ROUND_W - SAMPLE_W)
  `SGR_ASSERT_INIT(latency_fixed, LATENCY == 3)
  `SGR_ASSERT_KNOWN(en_known, en_i)
  `SGR_ASSERT(ovf_at_rail, ovf_o |-> at_rail(p_o.i) || at_rail(p_o.q))

endmodule
