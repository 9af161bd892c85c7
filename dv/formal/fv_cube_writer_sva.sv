`include "sgr_assert.svh"

module fv_cube_writer_sva
  import sgr_pkg::*;
#(
  localparam int unsigned TILE_W     = $clog2(TILE_CHIRPS),
  localparam int unsigned TILE_NUM_W = CHIRP_W - TILE_W
) (
  input logic                        clk_i,
  input logic                        rst_ni,
  input frame_ctx_t [           1:0] ctx_i,
  input logic                        abort_i,
  input logic                        abort_slot_i,
  input logic                        req_accept_i,
  input logic                        req_slot_i,
  input logic                        req_last_i,
  input logic       [TILE_NUM_W-1:0] req_tile_i,
  input logic       [     RANGE_W:0] req_bin_i,
  input addr_t                       req_addr_i,
  input logic                        wr_done_i,
  input logic                        front_done_i,
  input logic                        front_done_slot_i,
  input logic                        abort_done_i,
  input logic                        abort_done_slot_i
);

  // NEXT BURST PER SLOT
  logic  [1:0][TILE_NUM_W:0] next_tile_q;
  logic  [1:0][   RANGE_W:0] next_bin_q;
  logic  [1:0]               aborted_q;
  logic  [1:0][TILE_NUM_W:0] tiles;
  addr_t [1:0]               plane_bytes;
  addr_t                     expect_addr;

  // A compressed tile holds twice the chirps and a compressed plane half the
  // bytes. A DDM frame has one chirp per loop.
  for (genvar s = 0; s < 2; s++) begin : g_shape
    logic ddm;

    assign ddm = ctx_i[s].prof.mimo == MIMO_DDM;
    assign tiles[s] = (TILE_NUM_W + 1)'(((CHIRP_W + 1)'(ddm ? 1 : NUM_TX) <<
                                         ctx_i[s].prof.l_log2) >>
                                        (TILE_W + 32'(ctx_i[s].prof.compress)));
    assign plane_bytes[s] = (addr_t'(ddm ? NUM_RX * 4 : NUM_VCH * 4) << ctx_i[s].prof.l_log2) >>
        ctx_i[s].prof.compress;
  end

  assign expect_addr = ctx_i[req_slot_i].cube_base + (addr_t'(req_tile_i) << 8) +
      addr_t'(req_bin_i) * plane_bytes[req_slot_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_tile_q <= '0;
      next_bin_q  <= '0;
      aborted_q   <= '0;
    end else begin
      if (req_accept_i) begin
        next_bin_q[req_slot_i] <= req_last_i ? '0 : next_bin_q[req_slot_i] + 1'b1;
        if (req_last_i) begin
          next_tile_q[req_slot_i] <= next_tile_q[req_slot_i] + 1'b1;
        end
      end
      if (abort_i) begin
        aborted_q[abort_slot_i] <= 1'b1;
      end
      if (front_done_i) begin
        next_tile_q[front_done_slot_i] <= '0;
        next_bin_q[front_done_slot_i]  <= '0;
      end
      if (abort_done_i) begin
        next_tile_q[abort_done_slot_i] <= '0;
        next_bin_q[abort_done_slot_i]  <= '0;
        aborted_q[abort_done_slot_i]   <= 1'b0;
      end
    end
  end

  // B RESPONSES STILL OWED PER SLOT
  logic [6:0]      outstanding_q;
  logic [1:0][6:0] responses_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      responses_owed_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + 7'(req_accept_i) - 7'(wr_done_i);
      for (int s = 0; s < 2; s++) begin
        if (wr_done_i && responses_owed_q[s] != '0) begin
          responses_owed_q[s] <= responses_owed_q[s] - 1'b1;
        end
      end
      if (req_accept_i) begin
        responses_owed_q[req_slot_i] <= outstanding_q + 1'b1 - 7'(wr_done_i);
      end
    end
  end

  // PROPERTIES
  `SGR_ASSERT(
      burst_in_order,
      req_accept_i && !aborted_q[req_slot_i] |-> (TILE_NUM_W + 1)'(req_tile_i) == next_tile_q[req_slot_i] && req_bin_i == next_bin_q[req_slot_i])
  `SGR_ASSERT(
      burst_inside_frame,
      req_accept_i && !aborted_q[req_slot_i] |-> (TILE_NUM_W + 1)'(req_tile_i) < tiles[req_slot_i])
  `SGR_ASSERT(burst_address, req_accept_i |-> req_addr_i == expect_addr)
  `SGR_ASSERT(
      frame_every_burst,
      front_done_i |-> next_tile_q[front_done_slot_i] == tiles[front_done_slot_i] && next_bin_q[front_done_slot_i] == '0)
  `SGR_ASSERT(frame_after_responses, front_done_i |-> responses_owed_q[front_done_slot_i] == '0)

endmodule

bind sgr_cube_writer fv_cube_writer_sva u_sva (
  .clk_i            (clk_i),
  .rst_ni           (rst_ni),
  .ctx_i            (ctx_i),
  .abort_i          (abort_i),
  .abort_slot_i     (abort_slot_i),
  .req_accept_i     (req_accept),
  .req_slot_i       (req_slot),
  .req_last_i       (req_last),
  .req_tile_i       (tile_tag_q[req_tile_q].number),
  .req_bin_i        (tile_req_count_q[req_tile_q]),
  .req_addr_i       (wr_req_o.addr),
  .wr_done_i        (wr_done_i),
  .front_done_i     (front_done_o),
  .front_done_slot_i(front_done_slot_o),
  .abort_done_i     (abort_done_o),
  .abort_done_slot_i(abort_done_slot_o)
);
