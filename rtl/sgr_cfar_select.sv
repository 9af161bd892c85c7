// Radix selection of the k-th smallest masked value, three bits per cycle.
module sgr_cfar_select
  import sgr_pkg::*;
#(
  parameter  int unsigned SLOTS  = 42,
  localparam int unsigned RANK_W = $clog2(SLOTS + 1)
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  // LOAD
  input  logic                            load_i,
  input  logic [  SLOTS-1:0][POWER_W-1:0] values_i,
  input  logic [  SLOTS-1:0]              mask_i,
  input  logic [ RANK_W-1:0]              rank_i,    // 1 is the smallest
  // DIGIT STEPS
  input  logic                            step_i,
  output logic [POWER_W-1:0]              value_o    // valid in the last step
);

  `include "sgr_assert.svh"

  localparam int unsigned DIGIT_W = 3;
  localparam int unsigned DIGITS = (POWER_W + DIGIT_W - 1) / DIGIT_W;
  localparam int unsigned VALUE_W = DIGITS * DIGIT_W;
  localparam int unsigned RADIX = 1 << DIGIT_W;
  localparam int unsigned LEAVES = 1 << $clog2(SLOTS);

  typedef logic [DIGIT_W-1:0] digit_t;

  // Balanced adder tree, so the count is about log2(SLOTS) adds deep
  function automatic logic [RANK_W-1:0] count_ones(logic [SLOTS-1:0] bits);
    logic [RANK_W-1:0] node[LEAVES];
    for (int unsigned leaf = 0; leaf < LEAVES; leaf++) begin
      node[leaf] = (leaf < SLOTS) ? RANK_W'(bits[leaf]) : '0;
    end
    for (int unsigned width = LEAVES / 2; width >= 1; width = width / 2) begin
      for (int unsigned index = 0; index < width; index++) begin
        node[index] = node[2*index] + node[2*index+1];
      end
    end
    return node[0];
  endfunction

  // LANE STATE
  logic   [  SLOTS-1:0][VALUE_W-1:0] value_q;
  logic   [  SLOTS-1:0]              alive_q;
  logic   [ RANK_W-1:0]              rank_q;
  // The top digit bits above the value width shift out unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [VALUE_W-1:0]              result_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // DIGIT STEP
  digit_t [  SLOTS-1:0]              top;
  logic   [  RADIX-2:0][ RANK_W-1:0] at_most;  // alive values with top digit <= v
  digit_t                            digit;
  logic   [ RANK_W-1:0]              rank_d;
  logic   [  SLOTS-1:0]              alive_d;
  logic   [VALUE_W-1:0]              result_d;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      top[slot] = value_q[slot][VALUE_W-1-:DIGIT_W];
    end

    for (int unsigned v = 0; v < RADIX - 1; v++) begin
      logic [SLOTS-1:0] hits;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        hits[slot] = alive_q[slot] && (32'(top[slot]) <= v);
      end
      at_most[v] = count_ones(hits);
    end

    // The counts rise with v, so the digit is the number of counts below the rank
    digit  = '0;
    rank_d = rank_q;
    for (int unsigned v = 0; v < RADIX - 1; v++) begin
      if (at_most[v] < rank_q) begin
        digit  = digit_t'(v + 1);
        rank_d = rank_q - at_most[v];
      end
    end

    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      alive_d[slot] = alive_q[slot] && (top[slot] == digit);
    end

    result_d = {result_q[VALUE_W-DIGIT_W-1:0], digit};
  end

  assign value_o = result_d[POWER_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q  <= '0;
      alive_q  <= '0;
      rank_q   <= '0;
      result_q <= '0;
    end else if (load_i) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        value_q[slot] <= VALUE_W'(values_i[slot]);
      end
      alive_q  <= mask_i;
      rank_q   <= rank_i;
      result_q <= '0;
    end else if (step_i) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        value_q[slot] <= value_q[slot] << DIGIT_W;
      end
      alive_q  <= alive_d;
      rank_q   <= rank_d;
      result_q <= result_d;
    end
  end

  // ASSERTIONS
  `SGR_ASSERT_INIT(digits_cover_value, VALUE_W >= POWER_W && DIGITS == 11)
  `SGR_ASSERT_KNOWN(load_known, load_i)
  `SGR_ASSERT_KNOWN(step_known, step_i)

endmodule
