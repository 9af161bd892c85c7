`include "sgr_assert.svh"

module fv_doppler_planes_sva
  import sgr_pkg::*;
(
  input logic                     clk_i,
  input logic                     rst_ni,
  input frame_ctx_t [        1:0] ctx_i,
  input logic                     frame_fire_i,
  input logic                     frame_slot_i,
  input logic                     fill_fire_i,
  input logic                     fill_slot_i,
  input logic       [  RANGE_W:0] fill_range_i,
  input addr_t                    fill_addr_i,
  input logic                     wb_fire_i,
  input logic                     wb_slot_i,
  input logic                     wb_first_i,
  input logic       [RANGE_W-1:0] wb_range_i,
  input addr_t                    wb_addr_i
);

  localparam int unsigned ROW_BYTES = NUM_VCH * 4;  // one loop of every channel
  localparam int unsigned BLOCK_ROW_BYTES = NUM_VCH * 2;  // the same, compressed
  localparam int unsigned CHIRP_BYTES = NUM_RX * 4;  // one DDM chirp of every channel
  localparam int unsigned BLOCK_CHIRP_BYTES = NUM_RX * 2;

  function automatic addr_t plane_size(profile_t prof);
    if (prof.mimo == MIMO_DDM) begin
      return addr_t'(prof.compress ? BLOCK_CHIRP_BYTES : CHIRP_BYTES) << prof.l_log2;
    end
    return addr_t'(prof.compress ? BLOCK_ROW_BYTES : ROW_BYTES) << prof.l_log2;
  endfunction

  // Planes of one fill or write-back job
  function automatic logic [RANGE_W:0] job_planes(profile_t prof);
    return (prof.mimo == MIMO_DDM) ? (RANGE_W + 1)'(DDM_RUN_PLANES) : (RANGE_W + 1)'(1);
  endfunction

  // PLANES OF THE FRAME IN FILL AND WRITE-BACK
  logic              slot_q;
  logic  [RANGE_W:0] fill_next_q;
  logic  [RANGE_W:0] wb_next_q;
  logic  [RANGE_W:0] planes;
  addr_t             plane_bytes;

  assign planes = (RANGE_W + 1)'(1) << ctx_i[slot_q].prof.n_log2;
  assign plane_bytes = plane_size(ctx_i[slot_q].prof);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= 1'b0;
      fill_next_q <= '0;
      wb_next_q <= '0;
    end else begin
      if (frame_fire_i) begin
        slot_q <= frame_slot_i;
        fill_next_q <= '0;
      end else if (fill_fire_i) begin
        fill_next_q <= fill_next_q + job_planes(ctx_i[slot_q].prof);
      end
      if (wb_fire_i) begin
        wb_next_q <= (wb_first_i ? '0 : wb_next_q) + job_planes(ctx_i[wb_slot_i].prof);
      end
    end
  end

  // PROPERTIES
  `SGR_ASSERT(fill_plane_in_order,
              fill_fire_i |-> fill_range_i == fill_next_q && fill_slot_i == slot_q)
  `SGR_ASSERT(fill_plane_in_frame, fill_fire_i |-> fill_range_i < planes)
  `SGR_ASSERT(
      fill_plane_address,
      fill_fire_i |-> fill_addr_i == ctx_i[slot_q].cube_base + addr_t'(fill_range_i) * plane_bytes)
  `SGR_ASSERT(frame_after_last_plane, frame_fire_i |-> fill_next_q == '0 || fill_next_q == planes)
  `SGR_ASSERT(write_back_in_order,
              wb_fire_i |-> (RANGE_W + 1)'(wb_range_i) == (wb_first_i ? '0 : wb_next_q))
  `SGR_ASSERT(
      write_back_in_place,
      wb_fire_i |-> wb_addr_i == ctx_i[wb_slot_i].cube_base + addr_t'(wb_range_i) * plane_size(ctx_i[wb_slot_i].prof))

endmodule

bind sgr_doppler fv_doppler_planes_sva u_planes_sva (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .ctx_i       (ctx_i),
  .frame_fire_i(frame_fire),
  .frame_slot_i(frame_slot_i),
  .fill_fire_i (fill_fire),
  .fill_slot_i (frame_slot_q),
  .fill_range_i(next_range_q),
  .fill_addr_i (plane_addr_q),
  .wb_fire_i   (wb_fire),
  .wb_slot_i   (desc_q[wb_ptr_q].slot),
  .wb_first_i  (desc_q[wb_ptr_q].first),
  .wb_range_i  (desc_q[wb_ptr_q].range),
  .wb_addr_i   (desc_q[wb_ptr_q].plane_addr)
);
