// Three Doppler plane buffers, each two banks of four-sample words.
module sgr_doppler_planes
  import sgr_pkg::*;
#(
  parameter  int unsigned NUM_BUFS  = 3,
  parameter  int unsigned BUF_BEATS = LOOPS_MAX * NUM_VCH / 8,
  localparam int unsigned BUF_W     = $clog2(NUM_BUFS),
  localparam int unsigned BEAT_W    = $clog2(BUF_BEATS),
  localparam int unsigned WORD_W    = AXI_DATA_W / 2
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  // FILL WRITES, ONE BEAT ACROSS BOTH BANKS
  input  logic               fill_wr_en_i,
  input  logic  [ BUF_W-1:0] fill_wr_buf_i,
  input  logic  [BEAT_W-1:0] fill_wr_addr_i,
  input  beat_t              fill_wr_data_i,
  // COMPUTE READS AND WRITES, ONE WORD
  input  logic               cmp_rd_en_i,
  input  logic  [ BUF_W-1:0] cmp_rd_buf_i,
  input  logic               cmp_rd_bank_i,
  input  logic  [BEAT_W-1:0] cmp_rd_addr_i,
  output logic  [WORD_W-1:0] cmp_rd_data_o,
  input  logic               cmp_wr_en_i,
  input  logic  [ BUF_W-1:0] cmp_wr_buf_i,
  input  logic               cmp_wr_bank_i,
  input  logic  [BEAT_W-1:0] cmp_wr_addr_i,
  input  logic  [WORD_W-1:0] cmp_wr_data_i,
  // WRITE-BACK READS, ONE BEAT ACROSS BOTH BANKS
  input  logic               wb_rd_en_i,
  input  logic  [ BUF_W-1:0] wb_rd_buf_i,
  input  logic  [BEAT_W-1:0] wb_rd_addr_i,
  output beat_t              wb_rd_data_o
);

  `include "sgr_assert.svh"

  logic [NUM_BUFS-1:0][1:0][WORD_W-1:0] rd_data;

  for (genvar b = 0; b < NUM_BUFS; b++) begin : g_buf
    for (genvar k = 0; k < 2; k++) begin : g_bank
      logic              fill_sel;
      logic              cmp_wr_sel;
      logic              wb_sel;
      logic              cmp_rd_sel;
      logic              wr_en;
      logic [BEAT_W-1:0] wr_addr;
      logic [WORD_W-1:0] wr_data;
      logic              rd_en;
      logic [BEAT_W-1:0] rd_addr;

      assign fill_sel   = fill_wr_en_i && (fill_wr_buf_i == BUF_W'(b));
      assign cmp_wr_sel = cmp_wr_en_i && (cmp_wr_buf_i == BUF_W'(b)) && (cmp_wr_bank_i == 1'(k));
      assign wb_sel     = wb_rd_en_i && (wb_rd_buf_i == BUF_W'(b));
      assign cmp_rd_sel = cmp_rd_en_i && (cmp_rd_buf_i == BUF_W'(b)) && (cmp_rd_bank_i == 1'(k));

      assign wr_en      = fill_sel || cmp_wr_sel;
      assign wr_addr    = fill_sel ? fill_wr_addr_i : cmp_wr_addr_i;
      assign wr_data    = fill_sel ? fill_wr_data_i[k*WORD_W+:WORD_W] : cmp_wr_data_i;
      assign rd_en      = wb_sel || cmp_rd_sel;
      assign rd_addr    = wb_sel ? wb_rd_addr_i : cmp_rd_addr_i;

      sgr_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(BUF_BEATS)
      ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(rd_data[b][k]),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data)
      );

      `SGR_ASSERT(one_writer, !(fill_sel && cmp_wr_sel))
      `SGR_ASSERT(one_reader, !(wb_sel && cmp_rd_sel))
    end
  end

  // READ SELECT
  logic [BUF_W-1:0] cmp_buf_q;
  logic             cmp_bank_q;
  logic [BUF_W-1:0] wb_buf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_buf_q  <= '0;
      cmp_bank_q <= 1'b0;
      wb_buf_q   <= '0;
    end else begin
      if (cmp_rd_en_i) begin
        cmp_buf_q  <= cmp_rd_buf_i;
        cmp_bank_q <= cmp_rd_bank_i;
      end
      if (wb_rd_en_i) begin
        wb_buf_q <= wb_rd_buf_i;
      end
    end
  end

  assign cmp_rd_data_o = rd_data[cmp_buf_q][cmp_bank_q];
  assign wb_rd_data_o  = {rd_data[wb_buf_q][1], rd_data[wb_buf_q][0]};

  // CHECKS
  `SGR_ASSERT_INIT(buffers_legal, NUM_BUFS >= 2 && BUF_W + BEAT_W <= DEST_W)
  `SGR_ASSERT(fill_not_computed, fill_wr_en_i && cmp_rd_en_i |-> fill_wr_buf_i != cmp_rd_buf_i)
  `SGR_ASSERT(fill_not_written_back, fill_wr_en_i && wb_rd_en_i |-> fill_wr_buf_i != wb_rd_buf_i)
  `SGR_ASSERT(compute_not_written_back, cmp_wr_en_i && wb_rd_en_i |-> cmp_wr_buf_i != wb_rd_buf_i)

endmodule
