// Registered valid/ready slice with a skid register, one transfer per cycle.
`include "sgr_assert.svh"

module sgr_skid #(
  parameter int unsigned WIDTH = 32
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  // INPUT
  input  logic             in_valid_i,
  output logic             in_ready_o,
  input  logic [WIDTH-1:0] in_data_i,
  // OUTPUT
  output logic             out_valid_o,
  input  logic             out_ready_i,
  output logic [WIDTH-1:0] out_data_o
);

  logic out_valid_d;
  logic out_valid_q;
  logic skid_valid_d;
  logic skid_valid_q;
  logic in_ready_q;
  logic [WIDTH-1:0] out_data_d;
  logic [WIDTH-1:0] out_data_q;
  logic [WIDTH-1:0] skid_data_q;
  logic out_load;
  logic in_fire;

  assign in_ready_o = in_ready_q;
  assign in_fire = in_valid_i && in_ready_o;
  assign out_load = out_ready_i || !out_valid_q;

  // NEXT STATE
  always_comb begin
    out_valid_d  = out_valid_q;
    out_data_d   = out_data_q;
    skid_valid_d = skid_valid_q;

    if (out_load) begin
      if (skid_valid_q) begin
        out_valid_d  = 1'b1;
        out_data_d   = skid_data_q;
        skid_valid_d = 1'b0;
      end else begin
        out_valid_d = in_valid_i;
        out_data_d  = in_data_i;
      end
    end else if (in_fire) begin
      skid_valid_d = 1'b1;
    end
  end

  // CONTROL REGISTERS
  // Ready has a flop of its own, the inverse of skid_valid_q, so that the input port is driven
  // straight from a register and a sender may use it late in the cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      in_ready_q   <= 1'b1;
    end else begin
      out_valid_q  <= out_valid_d;
      skid_valid_q <= skid_valid_d;
      in_ready_q   <= !skid_valid_d;
    end
  end

  // DATA REGISTERS
  always_ff @(posedge clk_i) begin
    out_data_q <= out_data_d;
    if (in_fire && !out_load) begin
      skid_data_q <= in_data_i;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  // CHECKS
  `SGR_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `SGR_ASSERT_KNOWN(in_ready_known, in_ready_o)
  `SGR_ASSERT(out_held, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))
  `SGR_ASSERT(skid_only_when_stalled, skid_valid_q |-> out_valid_q)
  `SGR_ASSERT(ready_tracks_skid, in_ready_o == !skid_valid_q)

endmodule
