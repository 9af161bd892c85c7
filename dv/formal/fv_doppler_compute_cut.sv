module sgr_doppler_compute
  import sgr_pkg::*;
#(
  parameter  int unsigned NUM_BUFS  = 3,
  localparam int unsigned BUF_W     = $clog2(NUM_BUFS),
  localparam int unsigned NUM_BANKS = 6,
  localparam int unsigned BANK_W    = $clog2(NUM_BANKS),
  localparam int unsigned COLS      = NUM_RX / 2,
  localparam int unsigned COL_W     = $clog2(COLS),
  localparam int unsigned WORD_AW   = LOOP_W + COL_W,
  localparam int unsigned WORD_W    = AXI_DATA_W / 2,
  localparam int unsigned LANES     = 4
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 job_valid_i,
  output logic                 job_ready_o,
  input  logic  [   BUF_W-1:0] job_buf_i,
  input  logic                 job_half_i,
  input  logic  [ NLOG2_W-1:0] job_l_log2_i,
  input  logic  [         7:0] job_scale_i,
  input  logic                 job_dwin_bank_i,
  input  logic                 job_tdm_en_i,
  input  logic  [        15:0] job_tdm_step_i,
  input  logic                 job_ddm_i,
  input  logic  [         2:0] job_bands_i,
  input  logic  [         2:0] job_plane_i,
  input  logic                 job_final_i,
  output logic                 idle_o,
  output logic                 rd_en_o,
  output logic  [   BUF_W-1:0] rd_buf_o,
  output logic  [  BANK_W-1:0] rd_bank_o,
  output logic  [ WORD_AW-1:0] rd_addr_o,
  input  logic  [  WORD_W-1:0] rd_data_i,
  output logic                 wr_en_o,
  output logic  [   BUF_W-1:0] wr_buf_o,
  output logic  [  BANK_W-1:0] wr_bank_o,
  output logic  [ WORD_AW-1:0] wr_addr_o,
  output logic  [  WORD_W-1:0] wr_data_o,
  output logic                 wr2_en_o,
  output logic  [   BUF_W-1:0] wr2_buf_o,
  output logic  [  BANK_W-1:0] wr2_bank_o,
  output logic  [ WORD_AW-1:0] wr2_addr_o,
  output logic  [  WORD_W-1:0] wr2_data_o,
  output logic                 dwin_rd_en_o,
  output logic                 dwin_bank_o,
  output logic  [  LOOP_W-1:0] dwin_addr_o,
  input  logic  [        15:0] dwin_data_i,
  output logic                 res_valid_o,
  output cplx_t [   LANES-1:0] res_data_o,
  output logic  [  LOOP_W-1:0] res_bin_o,
  output logic                 res_first_o,
  output logic                 res_last_o,
  output logic                 res_half_o,
  output logic                 done_o,
  output logic  [   BUF_W-1:0] done_buf_o,
  output logic  [NUM_BUFS-1:0] ovf_o
);

  // Buffers leave in the order they came, each after a delay the harness
  // picks and only once its last plane job is in, and no plane buffer word is
  // read or written. A buffer enters with its first plane job.
  logic [NUM_BUFS-1:0][BUF_W-1:0] queue_q;
  logic [NUM_BUFS-1:0] complete_q;  // every plane job of the buffer taken
  logic [1:0] count_q;
  logic take;
  logic push;
  logic finish;

  assign job_ready_o = fv_doppler.compute_ready_i && (job_plane_i != '0 || count_q != 2'(NUM_BUFS));
  assign take = job_valid_i && job_ready_o;
  assign push = take && job_plane_i == '0;
  assign finish = take && job_plane_i != '0 && job_final_i;
  assign done_o = fv_doppler.compute_done_i && count_q != '0 && complete_q[0];
  assign done_buf_o = queue_q[0];
  assign idle_o = fv_doppler.compute_idle_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      complete_q <= '0;
    end else begin
      count_q <= count_q + 2'(push) - 2'(done_o);
      if (done_o) begin
        for (int k = 0; k < NUM_BUFS - 1; k++) begin
          queue_q[k] <= queue_q[k+1];
          complete_q[k] <= complete_q[k+1];
        end
      end
      if (push) begin
        queue_q[count_q-2'(done_o)] <= job_buf_i;
        complete_q[count_q-2'(done_o)] <= job_final_i;
      end
      if (finish) begin
        complete_q[count_q-2'(done_o)-1'b1] <= 1'b1;
      end
    end
  end

  assign rd_en_o = 1'b0;
  assign rd_buf_o = '0;
  assign rd_bank_o = '0;
  assign rd_addr_o = '0;
  assign wr_en_o = 1'b0;
  assign wr_buf_o = '0;
  assign wr_bank_o = '0;
  assign wr_addr_o = '0;
  assign wr_data_o = '0;
  assign wr2_en_o = 1'b0;
  assign wr2_buf_o = '0;
  assign wr2_bank_o = '0;
  assign wr2_addr_o = '0;
  assign wr2_data_o = '0;
  assign dwin_rd_en_o = 1'b0;
  assign dwin_bank_o = 1'b0;
  assign dwin_addr_o = '0;
  assign res_valid_o = 1'b0;
  assign res_data_o = '0;
  assign res_bin_o = '0;
  assign res_first_o = 1'b0;
  assign res_last_o = 1'b0;
  assign res_half_o = 1'b0;
  assign ovf_o = '0;

endmodule
