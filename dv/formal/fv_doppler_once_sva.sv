`include "sgr_assert.svh"

module fv_doppler_once_sva
  import sgr_pkg::*;
#(
  localparam int unsigned BURST_BYTES = MAX_BURST * AXI_DATA_W / 8,
  localparam int unsigned K_W         = 16,
  localparam int unsigned WIDE_W      = AXI_ADDR_W + 1
) (
  input logic                   clk_i,
  input logic                   rst_ni,
  input frame_ctx_t [      1:0] ctx_i,
  input logic                   frame_fire_i,
  input logic                   frame_slot_i,
  input logic                   rd_fire_i,
  input addr_t                  rd_addr_i,
  input logic                   wb_fire_i,
  input addr_t                  wb_addr_i,
  input logic                   wr_fire_i,
  input addr_t                  wr_addr_i,
  input logic                   wm_valid_i,
  input logic                   wm_slot_i,
  input logic       [RANGE_W:0] wm_count_i
);

  // CUBE OF EACH HELD SLOT
  logic [1:0] held_q;
  logic [1:0][WIDE_W-1:0] base_q;
  logic [1:0][WIDE_W-1:0] limit_q;
  logic [1:0][K_W-1:0] planes_q;  // fill and write-back jobs, planes or DDM runs
  logic [1:0][K_W-1:0] total_q;  // planes
  logic [1:0][K_W-1:0] plane_bursts_q;
  logic [1:0][K_W-1:0] read_q;  // read bursts of the frame
  logic [1:0][K_W-1:0] handed_q;  // planes handed to the writer
  logic [1:0][K_W-1:0] written_q;  // write-back bursts
  logic [1:0] rd_in;
  logic [1:0] wb_in;
  logic [1:0] wr_in;
  logic [1:0] finish;

  for (genvar s = 0; s < 2; s++) begin : g_slot
    logic [WIDE_W-1:0] plane_bytes;

    logic ddm;

    // A DDM job is a run of eight planes of NUM_RX channels
    assign ddm = (ctx_i[s].prof.mimo == MIMO_DDM);
    assign plane_bytes = ddm ?
        (WIDE_W'(DDM_RUN_PLANES * NUM_RX * (ctx_i[s].prof.compress ? 2 : 4)) << ctx_i[s].prof.l_log2) :
        (WIDE_W'(NUM_VCH * (ctx_i[s].prof.compress ? 2 : 4)) << ctx_i[s].prof.l_log2);
    assign rd_in[s] = held_q[s] && WIDE_W'(rd_addr_i) >= base_q[s] && WIDE_W'(rd_addr_i) < limit_q[s];
    assign wb_in[s] = held_q[s] && WIDE_W'(wb_addr_i) >= base_q[s] && WIDE_W'(wb_addr_i) < limit_q[s];
    assign wr_in[s] = held_q[s] && WIDE_W'(wr_addr_i) >= base_q[s] && WIDE_W'(wr_addr_i) < limit_q[s];
    assign finish[s] = held_q[s] && wm_valid_i && wm_slot_i == 1'(s)
        && K_W'(wm_count_i) == total_q[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q[s] <= 1'b0;
        base_q[s] <= '0;
        limit_q[s] <= '0;
        planes_q[s] <= '0;
        total_q[s] <= '0;
        plane_bursts_q[s] <= '0;
        read_q[s] <= '0;
        handed_q[s] <= '0;
        written_q[s] <= '0;
      end else if (frame_fire_i && frame_slot_i == 1'(s)) begin
        held_q[s] <= 1'b1;
        base_q[s] <= WIDE_W'(ctx_i[s].cube_base);
        limit_q[s] <= WIDE_W'(ctx_i[s].cube_base) + (plane_bytes << ctx_i[s].prof.n_log2) /
            WIDE_W'(ddm ? DDM_RUN_PLANES : 1);
        planes_q[s] <= (K_W'(1) << ctx_i[s].prof.n_log2) / K_W'(ddm ? DDM_RUN_PLANES : 1);
        total_q[s] <= K_W'(1) << ctx_i[s].prof.n_log2;
        plane_bursts_q[s] <= K_W'(plane_bytes / WIDE_W'(BURST_BYTES));
        read_q[s] <= '0;
        handed_q[s] <= '0;
        written_q[s] <= '0;
      end else begin
        if (finish[s]) begin
          held_q[s] <= 1'b0;
        end
        if (rd_fire_i && rd_in[s]) begin
          read_q[s] <= read_q[s] + 1'b1;
        end
        if (wb_fire_i && wb_in[s]) begin
          handed_q[s] <= handed_q[s] + 1'b1;
        end
        if (wr_fire_i && wr_in[s]) begin
          written_q[s] <= written_q[s] + 1'b1;
        end
      end
    end

    // PROPERTIES
    `SGR_ASSERT(cube_read_in_order,
                rd_fire_i && rd_in[s] |->
                WIDE_W'(rd_addr_i) == base_q[s] + WIDE_W'(read_q[s]) * WIDE_W'(BURST_BYTES))
    `SGR_ASSERT(cube_read_once,
                rd_fire_i && rd_in[s] |-> read_q[s] < planes_q[s] * plane_bursts_q[s])
    `SGR_ASSERT(plane_handed_in_order,
                wb_fire_i && wb_in[s] |->
                WIDE_W'(wb_addr_i) == base_q[s] + WIDE_W'(handed_q[s]) * (plane_bytes))
    `SGR_ASSERT(plane_handed_once, wb_fire_i && wb_in[s] |-> handed_q[s] < planes_q[s])
    `SGR_ASSERT(plane_handed_after_reads,
                wb_fire_i && wb_in[s] |-> read_q[s] >= (handed_q[s] + 1'b1) * plane_bursts_q[s])
    `SGR_ASSERT(cube_written_in_order,
                wr_fire_i && wr_in[s] |->
                WIDE_W'(wr_addr_i) == base_q[s] + WIDE_W'(written_q[s]) * WIDE_W'(BURST_BYTES))
    `SGR_ASSERT(cube_written_after_read, wr_fire_i && wr_in[s] |-> written_q[s] < read_q[s])
    `SGR_ASSERT(frame_complete_once,
                finish[s] |-> read_q[s] == planes_q[s] * plane_bursts_q[s]
                && handed_q[s] == planes_q[s] && written_q[s] == planes_q[s] * plane_bursts_q[s])
  end

  `SGR_ASSERT(cube_read_of_held_slot, rd_fire_i |-> rd_in != '0)
  `SGR_ASSERT(frame_of_free_slot, frame_fire_i |-> !held_q[frame_slot_i])

endmodule

bind sgr_doppler fv_doppler_once_sva u_once_sva (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .ctx_i       (ctx_i),
  .frame_fire_i(frame_fire),
  .frame_slot_i(frame_slot_i),
  .rd_fire_i   (rd_req_valid_o && rd_req_ready_i),
  .rd_addr_i   (rd_req_o.addr),
  .wb_fire_i   (wb_fire),
  .wb_addr_i   (desc_q[wb_ptr_q].plane_addr),
  .wr_fire_i   (wr_req_valid_o && wr_req_ready_i),
  .wr_addr_i   (wr_req_o.addr),
  .wm_valid_i  (wm_valid_o),
  .wm_slot_i   (wm_slot_o),
  .wm_count_i  (wm_count_o)
);
