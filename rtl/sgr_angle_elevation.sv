// Elevation transforms of the angle spectrum on two lanes, followed by the power of each cell.
`include "sgr_assert.svh"

module sgr_angle_elevation
  import sgr_pkg::*;
#(
  localparam int unsigned TR_ADDR_W = 9  // row and column pair
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  frame_ctx_t [          1:0]       ctx_i,
  // TRANSPOSE BUFFERS
  input  logic       [          1:0]       tr_full_i,
  input  logic       [          1:0]       tr_slot_i,
  input  logic       [          1:0]       tr_ovf_i,
  output logic                             tr_release_o,
  output logic                             tr_rd_en_o,
  output logic                             tr_rd_buf_o,
  output logic       [TR_ADDR_W-1:0]       tr_rd_addr_o,
  input  cplx_t      [          1:0]       tr_rd_data_i,
  // RESULT SPACE DOWNSTREAM
  input  logic                             credit_i,
  output logic                             take_o,
  // POWER OF COLUMNS 2j AND 2j + 1
  output logic                             pw_valid_o,
  output logic       [          3:0]       pw_row_o,
  output logic       [          1:0][31:0] pw_power_o,
  output logic                             pw_pair_last_o,  // last cell of the column pair
  output logic                             pw_det_last_o,   // last cell of the detection
  output logic                             pw_slot_o,
  output logic                             pw_ovf_o
);

  localparam int unsigned EL_LOG2 = 4;
  localparam int unsigned COLUMN_PAIRS = 32;

  typedef struct packed {
    logic slot;
    logic ovf;
  } meta_t;

  // TRANSPOSE READS
  logic active_q;
  logic tr_idx_q;
  logic [4:0] pair_q;
  logic [3:0] row_q;
  logic data_valid_q;
  logic data_last_q;
  logic data_swap_q;
  logic data_slot_q;
  logic issue;
  logic last_issue;
  logic start;
  logic start_idx;
  logic start_idle;
  logic lane_accept;
  logic [1:0] lane_ready;
  logic meta_ready;
  meta_t meta_in;

  // As in the azimuth pass, the next buffer starts with the last read of the current one.
  // An idle pass issues its first read in the cycle it starts.
  assign lane_accept = data_valid_q && (&lane_ready);
  assign start_idle = !active_q && tr_full_i[tr_idx_q] && credit_i && meta_ready;
  assign issue = (active_q || start_idle) && (!data_valid_q || lane_accept);
  assign last_issue = issue && active_q && (row_q == '1) && (pair_q == '1);
  assign start_idx = active_q ? !tr_idx_q : tr_idx_q;
  assign start = start_idle || (last_issue && tr_full_i[start_idx] && credit_i && meta_ready);
  assign meta_in = '{slot: tr_slot_i[start_idx], ovf: tr_ovf_i[start_idx]};
  assign take_o = start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      tr_idx_q <= 1'b0;
      pair_q <= '0;
      row_q <= '0;
      data_valid_q <= 1'b0;
      data_last_q <= 1'b0;
      data_swap_q <= 1'b0;
      data_slot_q <= 1'b0;
    end else begin
      if (issue) begin
        row_q <= row_q + 4'(1);
        if (row_q == '1) begin
          pair_q <= pair_q + 5'(1);
        end
      end
      if (last_issue) begin
        active_q <= 1'b0;
        tr_idx_q <= !tr_idx_q;
      end
      if (start) begin
        active_q <= 1'b1;
      end
      if (issue) begin
        data_valid_q <= 1'b1;
        data_last_q  <= (row_q == '1);
        data_swap_q  <= row_q[0];
        data_slot_q  <= tr_slot_i[tr_idx_q];
      end else if (lane_accept) begin
        data_valid_q <= 1'b0;
      end
    end
  end

  // The buffer is released with its last read, and the RAM returns the old
  // data if the azimuth side writes it in that cycle.
  assign tr_release_o = last_issue;
  assign tr_rd_en_o   = issue;
  assign tr_rd_buf_o  = tr_idx_q;
  assign tr_rd_addr_o = {row_q, pair_q};

  // LANES, EVEN COLUMNS AND ODD COLUMNS
  logic [1:0] out_valid;
  cplx_t [1:0] out_data;
  logic [1:0][EL_LOG2-1:0] out_index;
  logic [1:0] out_last;
  logic [1:0] out_ovf;

  for (genvar l = 0; l < 2; l++) begin : g_lane
    sgr_fft_lane #(
      .MAX_LOG2(EL_LOG2)
    ) u_lane (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .nlog2_i    (NLOG2_W'(EL_LOG2)),
      .scale_i    (ctx_i[data_slot_q].prof.el_scale),
      .in_valid_i (data_valid_q && lane_ready[1-l]),
      .in_ready_o (lane_ready[l]),
      .in_data_i  (tr_rd_data_i[1'(l)^data_swap_q]),
      .in_last_i  (data_last_q),
      .out_valid_o(out_valid[l]),
      .out_ready_i(1'b1),
      .out_data_o (out_data[l]),
      .out_index_o(out_index[l]),
      .out_last_o (out_last[l]),
      .ovf_o      (out_ovf[l])
    );
  end

  // DETECTIONS IN THE LANES
  meta_t meta_out;
  logic meta_valid;
  logic [4:0] out_pair_q;
  logic ovf_acc_q;
  logic det_last;

  assign det_last = out_valid[0] && out_last[0] && (out_pair_q == 5'(COLUMN_PAIRS - 1));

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
    .out_ready_i(det_last),
    .out_data_o (meta_out),
    .count_o    ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_pair_q <= '0;
      ovf_acc_q  <= 1'b0;
    end else if (out_valid[0]) begin
      if (out_last[0]) begin
        out_pair_q <= out_pair_q + 5'(1);
      end
      ovf_acc_q <= !det_last && (ovf_acc_q || (|out_ovf));
    end
  end

  // POWER
  logic [1:0] sq_valid_q;
  logic [1:0][30:0] sq_i_q;
  logic [1:0][30:0] sq_q_q;
  logic [1:0][3:0] sq_row_q;
  logic [1:0] sq_pair_last_q;
  logic [1:0] sq_det_last_q;
  logic [1:0] sq_slot_q;
  logic [1:0] sq_ovf_q;
  logic [1:0][31:0] power_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_valid_q <= '0;
    end else begin
      sq_valid_q <= {sq_valid_q[0], out_valid[0]};
    end
  end

  function automatic logic [30:0] square(logic signed [SAMPLE_W-1:0] value);
    logic signed [2*SAMPLE_W-1:0] wide;
    wide = (2 * SAMPLE_W)'(value);
    return 31'(wide * wide);
  endfunction

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < 2; l++) begin
      sq_i_q[l]  <= square(out_data[l].i);
      sq_q_q[l]  <= square(out_data[l].q);
      power_q[l] <= 32'(sq_i_q[l]) + 32'(sq_q_q[l]);
    end
    sq_row_q       <= {sq_row_q[0], out_index[0]};
    sq_pair_last_q <= {sq_pair_last_q[0], out_last[0]};
    sq_det_last_q  <= {sq_det_last_q[0], det_last};
    sq_slot_q      <= {sq_slot_q[0], meta_out.slot};
    sq_ovf_q       <= {sq_ovf_q[0], meta_out.ovf || ovf_acc_q || (|out_ovf)};
  end

  assign pw_valid_o     = sq_valid_q[1];
  assign pw_row_o       = sq_row_q[1];
  assign pw_power_o     = power_q;
  assign pw_pair_last_o = sq_pair_last_q[1];
  assign pw_det_last_o  = sq_det_last_q[1];
  assign pw_slot_o      = sq_slot_q[1];
  assign pw_ovf_o       = sq_ovf_q[1];

  // CHECKS
  `SGR_ASSERT_KNOWN(issue_known, issue)
  `SGR_ASSERT(lanes_in_step, out_valid[0] == out_valid[1])
  `SGR_ASSERT(lanes_same_bin,
              out_valid[0] |-> out_index[0] == out_index[1] && out_last[0] == out_last[1])
  `SGR_ASSERT(lanes_ready_together, lane_ready[0] == lane_ready[1])
  `SGR_ASSERT(meta_for_output, out_valid[0] |-> meta_valid)
  `SGR_ASSERT(read_of_full_buffer, tr_rd_en_o |-> tr_full_i[tr_rd_buf_o])

endmodule
