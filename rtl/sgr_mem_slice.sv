// One-entry request register of a memory-port client, with its ready output taken from a flop.
`include "sgr_assert.svh"

module sgr_mem_slice #(
  parameter int unsigned WIDTH = 32
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  // CLIENT SIDE
  input  logic             in_valid_i,
  output logic             in_ready_o,
  input  logic [WIDTH-1:0] in_data_i,
  // ARBITER SIDE
  output logic             out_valid_o,
  input  logic             out_ready_i,
  output logic [WIDTH-1:0] out_data_o
);

  logic             valid_d;
  logic             valid_q;
  logic             ready_q;
  logic [WIDTH-1:0] data_q;
  logic             in_fire;

  assign in_fire = in_valid_i && ready_q;
  assign valid_d = in_fire || (valid_q && !out_ready_i);

  // Ready is the registered complement of the next valid, so it stays low in reset and in the
  // first cycle after it. The slice takes a request every second cycle at most, which is all
  // that one direction of the port grants.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      valid_q <= valid_d;
      ready_q <= !valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire) data_q <= in_data_i;
  end

  assign in_ready_o  = ready_q;
  assign out_valid_o = valid_q;
  assign out_data_o  = data_q;

  // CHECKS
  `SGR_ASSERT_KNOWN(ready_known, in_ready_o)
  `SGR_ASSERT_KNOWN(valid_known, out_valid_o)
  `SGR_ASSERT(ready_when_empty, ready_q |-> !valid_q)
  `SGR_ASSERT(pop_when_held, out_ready_i |-> out_valid_o)
  `SGR_ASSERT(held_stable, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))

endmodule
