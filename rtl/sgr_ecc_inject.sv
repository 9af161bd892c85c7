// Error injection into the code words written to a protected memory.
`include "sgr_assert.svh"

module sgr_ecc_inject
  import sgr_pkg::*;
#(
  parameter int unsigned NUM_BANKS = 2,
  parameter int unsigned CODE_W    = 72
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  ecc_inject_t                             inject_i,
  input  logic        [NUM_BANKS-1:0]             write_i,    // bank written this cycle
  output logic        [NUM_BANKS-1:0][CODE_W-1:0] flip_o,
  output logic                                    injected_o
);

  logic [CODE_W-1:0] mask;
  logic [NUM_BANKS-1:0] first_write;
  logic single_shot;
  logic spent_q;  // single shot applied, waiting for the disarm
  logic applied;

  // Bit indices past the code word flip nothing
  always_comb begin
    mask = '0;
    for (int unsigned i = 0; i < CODE_W; i++) begin
      mask[i] = ECC_BIT_W'(i) == inject_i.bit_a ||
          (inject_i.two_bits && ECC_BIT_W'(i) == inject_i.bit_b);
    end
  end

  // LOWEST BANK WRITTEN
  always_comb begin
    first_write = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (write_i[b]) begin
        first_write = '0;
        first_write[b] = 1'b1;
      end
    end
  end

  assign single_shot = inject_i.armed && !inject_i.continuous && !spent_q;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      flip_o[b] = '0;
      if ((inject_i.armed && inject_i.continuous && write_i[b]) ||
          (single_shot && first_write[b])) begin
        flip_o[b] = mask;
      end
    end
  end

  assign applied = inject_i.armed && (inject_i.continuous || !spent_q) && write_i != '0;

  // The shot is spent until control disarms, so a late disarm never hits a second write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spent_q <= 1'b0;
      injected_o <= 1'b0;
    end else begin
      spent_q <= inject_i.armed && (spent_q || (!inject_i.continuous && write_i != '0));
      injected_o <= applied;
    end
  end

  `SGR_ASSERT(one_shot_one_bank, single_shot |-> $countones(first_write) <= 1)
  `SGR_ASSERT_INIT(bit_index_wide_enough, CODE_W <= (1 << ECC_BIT_W))

endmodule
