module fv_fft_lane_scale
  import sgr_pkg::*;
#(
  parameter int unsigned MAX_LOG2 = 6
) (
  input logic                 clk_i,
  input logic                 rst_ni,
  input logic  [ NLOG2_W-1:0] nlog2_i,
  input logic  [MAX_LOG2-1:0] scale_i,
  input logic                 in_valid_i,
  input cplx_t                in_data_i,
  input logic                 in_last_i,
  input logic                 out_ready_i
);

  localparam int unsigned NUM_R22 = MAX_LOG2 / 2;
  localparam int unsigned SCALE_W = 2 * NUM_R22 + 1;

  /* verilator lint_off UNUSEDSIGNAL */
  logic in_ready;
  logic out_valid;
  cplx_t out_data;
  logic [MAX_LOG2-1:0] out_index;
  logic out_last;
  logic ovf;
  /* verilator lint_on UNUSEDSIGNAL */

  sgr_fft_lane #(
    .MAX_LOG2(MAX_LOG2)
  ) u_lane (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .nlog2_i    (nlog2_i),
    .scale_i    (scale_i),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready),
    .in_data_i  (in_data_i),
    .in_last_i  (in_last_i),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data),
    .out_index_o(out_index),
    .out_last_o (out_last),
    .ovf_o      (ovf)
  );

  // RESET IN THE FIRST CYCLE
  logic past_valid_q = 1'b0;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
  end

  always_comb begin
    if (!past_valid_q) begin
      assume (!rst_ni);
    end
    if (in_valid_i && u_lane.starting) begin
      assume (32'(nlog2_i) >= 3 && 32'(nlog2_i) <= MAX_LOG2);
    end
  end

  // MUTANT SCALE REGISTERS
  // The mutant differs from the lane only in the scale register of each
  // twiddle block, which it loads in every advance except the one of a first
  // sample. That register is read only by the next stage, and only in an
  // advance with its own first sample. The two designs therefore agree
  // whenever the shadow below equals the lane's register at those reads.
  for (genvar k = 0; k < NUM_R22; k++) begin : g_stage
    if (MAX_LOG2 - 2 * k > 2) begin : g_twiddle
      logic [SCALE_W-1:0] shadow_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          shadow_q <= '0;
        end else if (u_lane.en && !u_lane.g_stage[k].u_stage.g_twiddle.first) begin
          shadow_q <= u_lane.g_stage[k].u_stage.link_scale[2];
        end
      end

      always_comb begin
        if (rst_ni && u_lane.en && u_lane.g_stage[k+1].u_stage.g_bfly[0].first) begin
          assert (shadow_q == u_lane.g_stage[k].u_stage.g_twiddle.scale_q);
        end
      end

      // A new scale word handed to the next stage
      always_comb begin
        cover (rst_ni && u_lane.en && u_lane.g_stage[k+1].u_stage.g_bfly[0].first &&
               u_lane.g_stage[k].u_stage.g_twiddle.scale_q !=
               u_lane.g_stage[k+1].u_stage.g_bfly[0].scale_q);
      end
    end
  end

endmodule
