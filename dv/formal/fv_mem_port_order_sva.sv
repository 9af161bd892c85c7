`include "sgr_assert.svh"

module fv_mem_port_order_sva
  import sgr_pkg::*;
#(
  localparam int unsigned MARKS = 32
) (
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic    [NUM_WR_CLIENTS-1:0] wr_req_fire_i,
  input wr_req_t [NUM_WR_CLIENTS-1:0] wr_req_i,
  input logic                         b_fire_i,
  input logic    [      AXI_ID_W-1:0] b_id_i,
  input logic    [NUM_WR_CLIENTS-1:0] wr_done_i
);

  localparam int unsigned PAGE_LSB = 12;
  localparam int unsigned BEAT_LSB = 5;

  // PIECES UP TO EACH REQUEST
  // B responses of one ID come back in AW order, so a request is complete
  // once its ID has had as many B responses as the pieces up to its own.
  for (genvar c = 0; c < NUM_WR_CLIENTS; c++) begin : g_client
    logic [31:0] requests_q;
    logic [31:0] pieces_q;
    logic [31:0] responses_q;
    logic [31:0] dones_q;
    logic [31:0] pieces_next;
    logic [MARKS-1:0][31:0] mark_q;

    assign pieces_next = pieces_q + 32'd1
        + 32'({1'b0, wr_req_i[c].addr[PAGE_LSB-1:BEAT_LSB]} + 8'(wr_req_i[c].len) >= 8'd128);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        requests_q <= '0;
        pieces_q <= '0;
        responses_q <= '0;
        dones_q <= '0;
      end else begin
        if (wr_req_fire_i[c]) begin
          requests_q <= requests_q + 1'b1;
          pieces_q <= pieces_next;
          mark_q[requests_q[$clog2(MARKS)-1:0]] <= pieces_next;
        end
        if (b_fire_i && b_id_i == AXI_ID_W'(c)) begin
          responses_q <= responses_q + 1'b1;
        end
        if (wr_done_i[c]) begin
          dones_q <= dones_q + 1'b1;
        end
      end
    end

    `SGR_ASSERT(requests_within_marks, requests_q - dones_q <= MARKS)
    `SGR_ASSERT(done_has_request, wr_done_i[c] |-> dones_q != requests_q)
    `SGR_ASSERT(done_after_every_piece,
                wr_done_i[c] |-> responses_q >= mark_q[dones_q[$clog2(MARKS)-1:0]])
  end

endmodule

bind sgr_mem_port fv_mem_port_order_sva u_order_sva (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .wr_req_fire_i(wr_req_valid_i & wr_req_ready_o),
  .wr_req_i     (wr_req_i),
  .b_fire_i     (m_axi_bvalid_i && m_axi_bready_o),
  .b_id_i       (m_axi_bid_i),
  .wr_done_i    (wr_done_o)
);
