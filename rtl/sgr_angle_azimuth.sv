// Azimuth transforms of the angle grid on two lanes, written to a banked transpose buffer.
`include "sgr_assert.svh"

module sgr_angle_azimuth
  import sgr_pkg::*;
#(
  localparam int unsigned GRID_ADDR_W = 9,  // row pair and column
  localparam int unsigned TR_ADDR_W   = 9   // row and column pair
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  frame_ctx_t [            1:0] ctx_i,
  // GRIDS
  input  logic       [            1:0] grid_full_i,
  input  logic       [            1:0] grid_slot_i,
  input  logic       [            1:0] grid_ovf_i,
  output logic                         grid_release_o,
  output logic                         grid_rd_en_o,
  output logic                         grid_rd_buf_o,
  output logic       [GRID_ADDR_W-1:0] grid_rd_addr_o,
  input  cplx_t      [            1:0] grid_rd_data_i,
  // TRANSPOSE BUFFERS TO THE ELEVATION TRANSFORM
  output logic       [            1:0] tr_full_o,
  output logic       [            1:0] tr_slot_o,
  output logic       [            1:0] tr_ovf_o,
  input  logic                         tr_release_i,
  input  logic                         tr_rd_en_i,
  input  logic                         tr_rd_buf_i,
  input  logic       [  TR_ADDR_W-1:0] tr_rd_addr_i,
  output cplx_t      [            1:0] tr_rd_data_o     // bank 0, bank 1
);

  localparam int unsigned AZ_LOG2 = 6;
  localparam int unsigned ROW_PAIRS = 8;

  typedef struct packed {
    logic slot;
    logic ovf;
  } meta_t;

  // GRID READS
  logic active_q;
  logic grid_idx_q;
  logic [GRID_ADDR_W-1:0] pos_q;  // row pair and column of the next read
  logic data_valid_q;
  logic data_last_q;
  logic data_slot_q;
  logic issue;
  logic last_issue;
  logic start;
  logic start_idx;
  logic lane_accept;
  logic [1:0] lane_ready;
  logic meta_ready;
  meta_t meta_in;

  // The next grid starts in the cycle of the last read of the current one,
  // so back-to-back detections leave no gap in the lanes.
  assign lane_accept = data_valid_q && (&lane_ready);
  assign issue = active_q && (!data_valid_q || lane_accept);
  assign last_issue = issue && (pos_q == '1);
  assign start_idx = active_q ? !grid_idx_q : grid_idx_q;
  assign start = (!active_q || last_issue) && grid_full_i[start_idx] && meta_ready;
  assign meta_in = '{slot: grid_slot_i[start_idx], ovf: grid_ovf_i[start_idx]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      grid_idx_q <= 1'b0;
      pos_q <= '0;
      data_valid_q <= 1'b0;
      data_last_q <= 1'b0;
      data_slot_q <= 1'b0;
      grid_release_o <= 1'b0;
    end else begin
      grid_release_o <= 1'b0;
      if (issue) begin
        pos_q <= pos_q + GRID_ADDR_W'(1);
      end
      if (last_issue) begin
        active_q <= 1'b0;
        grid_idx_q <= !grid_idx_q;
        grid_release_o <= 1'b1;
      end
      if (start) begin
        active_q <= 1'b1;
        pos_q <= '0;
      end
      if (issue) begin
        data_valid_q <= 1'b1;
        data_last_q  <= (pos_q[5:0] == '1);
        data_slot_q  <= grid_slot_i[grid_idx_q];
      end else if (lane_accept) begin
        data_valid_q <= 1'b0;
      end
    end
  end

  assign grid_rd_en_o   = issue;
  assign grid_rd_buf_o  = grid_idx_q;
  assign grid_rd_addr_o = pos_q;

  // LANES, EVEN ROWS AND ODD ROWS
  logic [1:0] out_valid;
  logic out_ready;
  cplx_t [1:0] out_data;
  logic [1:0][AZ_LOG2-1:0] out_index;
  logic [1:0] out_last;
  logic [1:0] out_ovf;

  for (genvar l = 0; l < 2; l++) begin : g_lane
    sgr_fft_lane #(
      .MAX_LOG2(AZ_LOG2)
    ) u_lane (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .nlog2_i    (NLOG2_W'(AZ_LOG2)),
      .scale_i    (ctx_i[data_slot_q].prof.az_scale),
      .in_valid_i (data_valid_q && lane_ready[1-l]),
      .in_ready_o (lane_ready[l]),
      .in_data_i  (grid_rd_data_i[l]),
      .in_last_i  (data_last_q),
      .out_valid_o(out_valid[l]),
      .out_ready_i(out_ready),
      .out_data_o (out_data[l]),
      .out_index_o(out_index[l]),
      .out_last_o (out_last[l]),
      .ovf_o      (out_ovf[l])
    );
  end

  // DETECTIONS IN THE LANES
  meta_t meta_out;
  logic  meta_valid;
  logic  out_fire;
  logic  out_done;

  sgr_fifo #(
    .WIDTH($bits(meta_t)),
    .DEPTH(4)
  ) u_meta (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (start),
    .in_ready_o (meta_ready),
    .in_data_i  (meta_in),
    .out_valid_o(meta_valid),
    .out_ready_i(out_done),
    .out_data_o (meta_out),
    .count_o    ()
  );

  // TRANSPOSE WRITES
  // Cell (e, k) sits in bank e[0] ^ k[0], so the two lanes (same k, rows 2p
  // and 2p + 1) write different banks, and so do the two elevation reads
  // (same e, columns 2j and 2j + 1).
  logic tr_idx_q;
  logic release_idx_q;
  logic [2:0] out_pair_q;
  logic ovf_acc_q;
  logic [1:0] tr_busy_q;
  logic [1:0] tr_slot_q;
  logic [1:0] tr_ovf_q;
  logic column_odd;
  logic [1:0] bank_we;
  logic [1:0][TR_ADDR_W:0] bank_addr;
  cplx_t [1:0] bank_data;

  assign out_ready  = !tr_busy_q[tr_idx_q] || (tr_release_i && release_idx_q == tr_idx_q);
  assign out_fire   = out_valid[0] && out_ready;
  assign out_done   = out_fire && out_last[0] && (out_pair_q == 3'(ROW_PAIRS - 1));
  assign column_odd = out_index[0][0];

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      bank_we[b]   = out_fire;
      bank_addr[b] = {tr_idx_q, out_pair_q, 1'(b) ^ column_odd, out_index[0][AZ_LOG2-1:1]};
      bank_data[b] = out_data[1'(b)^column_odd];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tr_idx_q <= 1'b0;
      release_idx_q <= 1'b0;
      out_pair_q <= '0;
      ovf_acc_q <= 1'b0;
      tr_busy_q <= '0;
      tr_slot_q <= '0;
      tr_ovf_q <= '0;
    end else begin
      if (out_fire) begin
        ovf_acc_q <= ovf_acc_q || (|out_ovf);
        if (out_last[0]) begin
          out_pair_q <= out_pair_q + 3'(1);
        end
      end
      if (out_done) begin
        ovf_acc_q <= 1'b0;
        tr_busy_q[tr_idx_q] <= 1'b1;
        tr_slot_q[tr_idx_q] <= meta_out.slot;
        tr_ovf_q[tr_idx_q] <= meta_out.ovf || ovf_acc_q || (|out_ovf);
        tr_idx_q <= !tr_idx_q;
      end
      if (tr_release_i) begin
        tr_busy_q[release_idx_q] <= 1'b0;
        release_idx_q <= !release_idx_q;
      end
    end
  end

  assign tr_full_o = tr_busy_q;
  assign tr_slot_o = tr_slot_q;
  assign tr_ovf_o  = tr_ovf_q;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    sgr_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(2 ** (TR_ADDR_W + 1))
    ) u_transpose (
      .clk_i    (clk_i),
      .rd_en_i  (tr_rd_en_i),
      .rd_addr_i({tr_rd_buf_i, tr_rd_addr_i}),
      .rd_data_o(tr_rd_data_o[b]),
      .wr_en_i  (bank_we[b]),
      .wr_addr_i(bank_addr[b]),
      .wr_data_i(bank_data[b])
    );
  end

  // CHECKS
  `SGR_COVER(output_waits_for_buffer, out_valid[0] && !out_ready)
  `SGR_ASSERT_KNOWN(issue_known, issue)
  `SGR_ASSERT(lanes_in_step, out_valid[0] == out_valid[1])
  `SGR_ASSERT(lanes_same_bin,
              out_valid[0] |-> out_index[0] == out_index[1] && out_last[0] == out_last[1])
  `SGR_ASSERT(lanes_ready_together, lane_ready[0] == lane_ready[1])
  `SGR_ASSERT(meta_for_output, out_fire |-> meta_valid)
  `SGR_ASSERT(write_of_free_buffer, out_fire |-> !tr_busy_q[tr_idx_q] || tr_release_i)
  `SGR_ASSERT(read_of_full_buffer, tr_rd_en_i |-> tr_busy_q[tr_rd_buf_i])
  `SGR_ASSERT(release_of_full, tr_release_i |-> tr_busy_q[release_idx_q])

endmodule
