module fv_doppler_fill
  import sgr_pkg::*;
#(
  localparam int unsigned NUM_BUFS  = 3,
  localparam int unsigned BUF_W     = $clog2(NUM_BUFS),
  localparam int unsigned ROW_BEATS = NUM_VCH / 8,
  localparam int unsigned BEAT_W    = $clog2(LOOPS_MAX * ROW_BEATS),
  localparam int unsigned WORD_AW   = $clog2(LOOPS_MAX * NUM_RX / 2),
  localparam int unsigned COUNT_W   = BEAT_W + 1
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  job_valid_i,
  input logic     [ BUF_W-1:0] job_buf_i,
  input addr_t                 job_addr_i,
  input logic     [       3:0] job_l_log2_i,
  input logic                  job_compress_i,
  input logic                  job_ddm_i,        // an 8-plane DDM run
  input logic                  rd_req_ready_i,
  input logic                  rd_resp_valid_i,
  input rd_resp_t              rd_resp_i,
  input logic     [BEAT_W-1:0] pick_burst_i      // symbolic burst of a plane
);

  localparam int unsigned BURST_BYTES = MAX_BURST * AXI_DATA_W / 8;

  logic                   job_ready;
  logic                   rd_req_valid;
  rd_req_t                rd_req;
  logic                   buf_wr_en;
  logic    [   BUF_W-1:0] buf_wr_buf;
  logic    [         1:0] buf_wr_pair;
  logic    [ WORD_AW-1:0] buf_wr_addr;
  logic                   buf_wr_block;
  logic    [ WORD_AW-1:0] buf_wr_next_addr;
  cplx_t   [BFP_CHANNELS-1:0] buf_wr_data;
  logic    [NUM_BUFS-1:0] done;
  logic                   err;
  logic                   format_err;
  logic    [   BUF_W-1:0] err_buf;
  logic    [ COUNT_W-1:0] job_beats;

  // A DDM job is a run of eight planes of L * NUM_RX samples
  assign job_beats = job_ddm_i ?
      (COUNT_W'(NUM_RX * DDM_RUN_PLANES / 8) << job_l_log2_i) >> job_compress_i :
      (COUNT_W'(ROW_BEATS) << job_l_log2_i) >> job_compress_i;

  sgr_doppler_fill #(
    .NUM_BUFS(NUM_BUFS),
    .BEAT_W  (BEAT_W),
    .WORD_AW (WORD_AW)
  ) u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .job_valid_i    (job_valid_i),
    .job_ready_o    (job_ready),
    .job_buf_i      (job_buf_i),
    .job_addr_i     (job_addr_i),
    .job_beats_i    (job_beats),
    .job_compress_i (job_compress_i),
    .rd_req_valid_o (rd_req_valid),
    .rd_req_ready_i (rd_req_ready_i),
    .rd_req_o       (rd_req),
    .rd_resp_valid_i(rd_resp_valid_i),
    .rd_resp_i      (rd_resp_i),
    .buf_wr_en_o    (buf_wr_en),
    .buf_wr_buf_o   (buf_wr_buf),
    .buf_wr_pair_o  (buf_wr_pair),
    .buf_wr_addr_o  (buf_wr_addr),
    .buf_wr_block_o (buf_wr_block),
    .buf_wr_next_addr_o(buf_wr_next_addr),
    .buf_wr_data_o  (buf_wr_data),
    .done_o         (done),
    .err_o          (err),
    .format_err_o   (format_err),
    .err_buf_o      (err_buf)
  );

  logic              past_valid_q = 1'b0;
  logic [BEAT_W-1:0] pick_burst_q;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
    pick_burst_q <= pick_burst_i;
  end

  // REFERENCE JOB
  logic               job_fire;
  logic               req_fire;
  logic               open_q;
  logic  [ BUF_W-1:0] buf_q;
  addr_t              addr_q;
  logic  [BEAT_W-1:0] bursts_q;
  logic  [BEAT_W-1:0] issued_q;
  logic  [       1:0] count_q;  // bursts at the picked index
  logic               hit;

  assign job_fire = job_valid_i && job_ready;
  assign req_fire = rd_req_valid && rd_req_ready_i;
  assign hit = req_fire && issued_q == pick_burst_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      buf_q <= '0;
      addr_q <= '0;
      bursts_q <= '0;
      issued_q <= '0;
      count_q <= '0;
    end else begin
      if (req_fire) begin
        issued_q <= issued_q + 1'b1;
        if (issued_q + 1'b1 == bursts_q) begin
          open_q <= 1'b0;
        end
      end
      if (hit && count_q != 2'd3) begin
        count_q <= count_q + 1'b1;
      end
      if (job_fire) begin
        open_q <= 1'b1;
        buf_q <= job_buf_i;
        addr_q <= job_addr_i;
        bursts_q <= BEAT_W'(job_beats >> $clog2(MAX_BURST));
        issued_q <= '0;
        count_q <= '0;
      end
    end
  end

  // ASSUMPTIONS
  always_comb begin
    assume (rst_ni == past_valid_q);
    if (past_valid_q) begin
      assume (pick_burst_i == pick_burst_q);
    end
    if (rst_ni && job_valid_i) begin
      assume (job_buf_i < BUF_W'(NUM_BUFS));
      assume (job_l_log2_i >= 4'd5 && job_l_log2_i <= 4'($clog2(LOOPS_MAX)));
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni && past_valid_q) begin
      assert (open_q == !job_ready);
      assert (count_q <= 2'd1);
      if (open_q) begin
        assert (issued_q < bursts_q);
        assert (count_q == 2'(pick_burst_i < issued_q));
        assert (u_dut.addr_q == addr_q + addr_t'(issued_q) * addr_t'(BURST_BYTES));
        assert (u_dut.dest_q == issued_q * BEAT_W'(MAX_BURST));
        assert (u_dut.buf_q == buf_q);
        assert (32'(u_dut.bursts_left_q) == 32'(bursts_q) - 32'(issued_q));
      end else begin
        assert (issued_q == bursts_q);
        assert (count_q == 2'(pick_burst_i < bursts_q));
      end
      if (req_fire) begin
        assert (rd_req.len == BURST_LEN_W'(MAX_BURST - 1));
        assert (rd_req.addr == addr_q + addr_t'(issued_q) * addr_t'(BURST_BYTES));
        assert (rd_req.dest == DEST_W'({buf_q, issued_q * BEAT_W'(MAX_BURST)}));
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_ni && past_valid_q) begin
      cover (!open_q && issued_q == bursts_q && bursts_q != '0 && count_q == 2'd1);
      cover (job_fire && job_ddm_i && job_compress_i && job_l_log2_i == 4'd5);
    end
  end

endmodule
