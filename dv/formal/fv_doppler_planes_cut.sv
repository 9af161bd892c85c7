module sgr_doppler_planes
  import sgr_pkg::*;
#(
  parameter  int unsigned NUM_BUFS    = 3,
  parameter  int unsigned BANK_WORDS  = LOOPS_MAX * NUM_RX / 2,
  localparam int unsigned BUF_W       = $clog2(NUM_BUFS),
  localparam int unsigned WORD_AW     = $clog2(BANK_WORDS),
  localparam int unsigned NUM_BANKS   = 6,
  localparam int unsigned BANK_W      = $clog2(NUM_BANKS),
  localparam int unsigned BANK_PAIR_W = 2,
  localparam int unsigned WORD_W      = AXI_DATA_W / 2
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          fill_wr_en_i,
  input  logic        [      BUF_W-1:0] fill_wr_buf_i,
  input  logic        [BANK_PAIR_W-1:0] fill_wr_pair_i,
  input  logic        [    WORD_AW-1:0] fill_wr_addr_i,
  input  logic                          fill_wr_block_i,
  input  logic        [    WORD_AW-1:0] fill_wr_next_addr_i,
  input  cplx_t       [BFP_CHANNELS-1:0] fill_wr_data_i,
  input  logic                          cmp_rd_en_i,
  input  logic        [      BUF_W-1:0] cmp_rd_buf_i,
  input  logic        [     BANK_W-1:0] cmp_rd_bank_i,
  input  logic        [    WORD_AW-1:0] cmp_rd_addr_i,
  output logic        [     WORD_W-1:0] cmp_rd_data_o,
  input  logic                          cmp_wr_en_i,
  input  logic        [      BUF_W-1:0] cmp_wr_buf_i,
  input  logic        [     BANK_W-1:0] cmp_wr_bank_i,
  input  logic        [    WORD_AW-1:0] cmp_wr_addr_i,
  input  logic        [     WORD_W-1:0] cmp_wr_data_i,
  input  logic                          cmp_wr2_en_i,
  input  logic        [      BUF_W-1:0] cmp_wr2_buf_i,
  input  logic        [     BANK_W-1:0] cmp_wr2_bank_i,
  input  logic        [    WORD_AW-1:0] cmp_wr2_addr_i,
  input  logic        [     WORD_W-1:0] cmp_wr2_data_i,
  input  logic                          wb_rd_en_i,
  input  logic        [      BUF_W-1:0] wb_rd_buf_i,
  input  logic        [BANK_PAIR_W-1:0] wb_rd_pair_i,
  input  logic        [    WORD_AW-1:0] wb_rd_addr_i,
  input  logic                          wb_rd_block_i,
  input  logic        [    WORD_AW-1:0] wb_rd_next_addr_i,
  output cplx_t       [BFP_CHANNELS-1:0] wb_rd_data_o,
  input  ecc_inject_t                   ecc_inject_i,
  output ecc_event_t                    ecc_event_o,
  output logic        [   NUM_BUFS-1:0] ecc_double_o
);

  // Addresses do not depend on plane data, so the buffers hold none.
  assign cmp_rd_data_o = '0;
  assign wb_rd_data_o  = '0;
  assign ecc_event_o   = '0;
  assign ecc_double_o  = '0;

endmodule
