// Three Doppler plane buffers, each six single-port banks of SECDED-coded four-sample words.
module sgr_doppler_planes
  import sgr_pkg::*;
  import sgr_secded_pkg::*;
#(
  parameter  int unsigned NUM_BUFS    = 3,
  parameter  int unsigned BANK_WORDS  = LOOPS_MAX * NUM_RX / 2,
  localparam int unsigned BUF_W       = $clog2(NUM_BUFS),
  localparam int unsigned WORD_AW     = $clog2(BANK_WORDS),
  localparam int unsigned NUM_BANKS   = 6,
  localparam int unsigned BANK_W      = $clog2(NUM_BANKS),
  localparam int unsigned BANK_PAIR_W = 2,                       // bank pair of a beat, 0 to 2
  localparam int unsigned WORD_W      = AXI_DATA_W / 2
) (
  input logic clk_i,
  input logic rst_ni,
  // FILL WRITES, ONE BEAT INTO A BANK PAIR OR ONE BLOCK INTO TWO
  input logic fill_wr_en_i,
  input logic [BUF_W-1:0] fill_wr_buf_i,
  input logic [BANK_PAIR_W-1:0] fill_wr_pair_i,
  input logic [WORD_AW-1:0] fill_wr_addr_i,
  input logic fill_wr_block_i,  // words 2 and 3 into the next pair
  input logic [WORD_AW-1:0] fill_wr_next_addr_i,
  input cplx_t [BFP_CHANNELS-1:0] fill_wr_data_i,
  // COMPUTE READS AND WRITES, ONE WORD EACH IN DIFFERENT BANKS
  input logic cmp_rd_en_i,
  input logic [BUF_W-1:0] cmp_rd_buf_i,
  input logic [BANK_W-1:0] cmp_rd_bank_i,
  input logic [WORD_AW-1:0] cmp_rd_addr_i,
  output logic [WORD_W-1:0] cmp_rd_data_o,  // two cycles after the read
  input logic cmp_wr_en_i,
  input logic [BUF_W-1:0] cmp_wr_buf_i,
  input logic [BANK_W-1:0] cmp_wr_bank_i,
  input logic [WORD_AW-1:0] cmp_wr_addr_i,
  input logic [WORD_W-1:0] cmp_wr_data_i,
  input logic cmp_wr2_en_i,  // a second compute write, in another bank
  input logic [BUF_W-1:0] cmp_wr2_buf_i,
  input logic [BANK_W-1:0] cmp_wr2_bank_i,
  input logic [WORD_AW-1:0] cmp_wr2_addr_i,
  input logic [WORD_W-1:0] cmp_wr2_data_i,
  // WRITE-BACK READS, ONE BEAT FROM A BANK PAIR OR ONE BLOCK FROM TWO
  input logic wb_rd_en_i,
  input logic [BUF_W-1:0] wb_rd_buf_i,
  input logic [BANK_PAIR_W-1:0] wb_rd_pair_i,
  input logic [WORD_AW-1:0] wb_rd_addr_i,
  input logic wb_rd_block_i,
  input logic [WORD_AW-1:0] wb_rd_next_addr_i,
  output cplx_t [BFP_CHANNELS-1:0] wb_rd_data_o,  // two cycles after the read
  // ECC
  input ecc_inject_t ecc_inject_i,
  output ecc_event_t ecc_event_o,
  output logic [NUM_BUFS-1:0] ecc_double_o  // a double error read from that buffer
);

  `include "sgr_assert.svh"

  localparam int unsigned BEAT_WORDS = 2;
  localparam int unsigned BLOCK_WORDS = 4;
  localparam int unsigned WORD_SAMPLES = 4;
  localparam int unsigned EVENT_BANK_W = 3;
  localparam int unsigned CHECK_W = check_width(WORD_W);
  localparam int unsigned CODE_W = WORD_W + CHECK_W;
  localparam int unsigned EVENT_WORD_W = ECC_ADDR_W - 2 - EVENT_BANK_W;
  localparam int unsigned NUM_DECODERS = 1 + BLOCK_WORDS;  // compute word, then write-back words

  typedef logic [CODE_W-1:0] code_t;

  function automatic logic [BANK_PAIR_W-1:0] next_pair(logic [BANK_PAIR_W-1:0] pair);
    return (pair == BANK_PAIR_W'(2)) ? '0 : pair + 1'b1;
  endfunction

  // ENCODE
  code_t [BLOCK_WORDS-1:0] fill_code;
  code_t                   cmp_code;
  code_t                   cmp2_code;

  for (genvar k = 0; k < BLOCK_WORDS; k++) begin : g_fill_enc
    sgr_secded_enc #(
      .DATA_W(WORD_W)
    ) u_enc (
      .data_i(fill_wr_data_i[k*WORD_SAMPLES+:WORD_SAMPLES]),
      .code_o(fill_code[k])
    );
  end

  sgr_secded_enc #(
    .DATA_W(WORD_W)
  ) u_cmp_enc (
    .data_i(cmp_wr_data_i),
    .code_o(cmp_code)
  );

  sgr_secded_enc #(
    .DATA_W(WORD_W)
  ) u_cmp2_enc (
    .data_i(cmp_wr2_data_i),
    .code_o(cmp2_code)
  );

  // ERROR INJECTION
  // An armed injection goes into one code word, a compute word ahead of the
  // fill words, and the word in the lower bank where both compute ports write.
  // It is then spent until armed drops, so a slow disarm does not hit a second
  // write.
  logic                    spent_q;
  logic                    inject_on;
  code_t                   flip;
  logic  [BLOCK_WORDS+1:0] writes;  // fill words, the compute word, the second compute word
  logic  [BLOCK_WORDS+1:0] target;
  code_t [BLOCK_WORDS+1:0] coded;
  code_t [BLOCK_WORDS+1:0] stored;

  assign inject_on = ecc_inject_i.armed && (ecc_inject_i.continuous || !spent_q);
  assign writes = {
    cmp_wr2_en_i,
    cmp_wr_en_i,
    {BEAT_WORDS{fill_wr_en_i && fill_wr_block_i}},
    {BEAT_WORDS{fill_wr_en_i}}
  };
  assign coded = {cmp2_code, cmp_code, fill_code};

  always_comb begin
    flip = '0;
    flip[ecc_inject_i.bit_a] = 1'b1;
    if (ecc_inject_i.two_bits) begin
      flip[ecc_inject_i.bit_b] = 1'b1;
    end
  end

  always_comb begin
    target = '0;
    if (inject_on) begin
      if (ecc_inject_i.continuous) begin
        target = writes;
      end else if (cmp_wr2_en_i && !(cmp_wr_en_i && cmp_wr_bank_i <= cmp_wr2_bank_i)) begin
        target[BLOCK_WORDS+1] = 1'b1;
      end else if (cmp_wr_en_i) begin
        target[BLOCK_WORDS] = 1'b1;
      end else if (fill_wr_en_i) begin
        target[0] = 1'b1;
      end
    end
  end

  for (genvar w = 0; w <= BLOCK_WORDS + 1; w++) begin : g_inject
    assign stored[w] = target[w] ? coded[w] ^ flip : coded[w];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spent_q <= 1'b0;
    end else if (!ecc_inject_i.armed) begin
      spent_q <= 1'b0;
    end else if (target != '0) begin
      spent_q <= 1'b1;
    end
  end

  // BANKS
  // A bank sees at most one access per cycle, because each buffer is in one
  // phase and compute never reads and writes one bank in the same cycle.
  code_t [   NUM_BUFS-1:0][NUM_BANKS-1:0] rd_code;
  logic  [BANK_PAIR_W-1:0]                fill_next_pair;
  logic  [BANK_PAIR_W-1:0]                wb_next_pair;

  assign fill_next_pair = next_pair(fill_wr_pair_i);
  assign wb_next_pair   = next_pair(wb_rd_pair_i);

  for (genvar b = 0; b < NUM_BUFS; b++) begin : g_buf
    for (genvar k = 0; k < NUM_BANKS; k++) begin : g_bank
      logic                fill_sel;
      logic                fill_first;  // bank takes word 0 or 1 of the fill
      logic                fill_second;  // bank takes word 2 or 3 of a block
      logic                cmp_wr_sel;
      logic                cmp_wr2_sel;
      logic                wb_first;
      logic                wb_second;
      logic                wb_sel;
      logic                cmp_rd_sel;
      logic                en;
      logic                we;
      logic  [WORD_AW-1:0] addr;
      code_t               wr_code;

      assign fill_first = (fill_wr_pair_i == BANK_PAIR_W'(k / 2));
      assign fill_second = fill_wr_block_i && (fill_next_pair == BANK_PAIR_W'(k / 2));
      assign fill_sel = fill_wr_en_i && (fill_wr_buf_i == BUF_W'(b)) && (fill_first || fill_second);
      assign cmp_wr_sel = cmp_wr_en_i && (cmp_wr_buf_i == BUF_W'(b)) &&
          (cmp_wr_bank_i == BANK_W'(k));
      assign cmp_wr2_sel = cmp_wr2_en_i && (cmp_wr2_buf_i == BUF_W'(b)) &&
          (cmp_wr2_bank_i == BANK_W'(k));
      assign wb_first = (wb_rd_pair_i == BANK_PAIR_W'(k / 2));
      assign wb_second = wb_rd_block_i && (wb_next_pair == BANK_PAIR_W'(k / 2));
      assign wb_sel = wb_rd_en_i && (wb_rd_buf_i == BUF_W'(b)) && (wb_first || wb_second);
      assign cmp_rd_sel = cmp_rd_en_i && (cmp_rd_buf_i == BUF_W'(b)) &&
          (cmp_rd_bank_i == BANK_W'(k));

      assign en = fill_sel || cmp_wr_sel || cmp_wr2_sel || wb_sel || cmp_rd_sel;
      assign we = fill_sel || cmp_wr_sel || cmp_wr2_sel;

      always_comb begin
        if (cmp_wr2_sel) begin
          wr_code = stored[BLOCK_WORDS+1];
        end else if (!fill_sel) begin
          wr_code = stored[BLOCK_WORDS];
        end else if (fill_first) begin
          wr_code = stored[k%2];
        end else begin
          wr_code = stored[BEAT_WORDS+k%2];
        end
      end

      always_comb begin
        if (fill_sel) begin
          addr = fill_first ? fill_wr_addr_i : fill_wr_next_addr_i;
        end else if (cmp_wr_sel) begin
          addr = cmp_wr_addr_i;
        end else if (cmp_wr2_sel) begin
          addr = cmp_wr2_addr_i;
        end else if (wb_sel) begin
          addr = wb_first ? wb_rd_addr_i : wb_rd_next_addr_i;
        end else begin
          addr = cmp_rd_addr_i;
        end
      end

      sgr_ram_1p #(
        .WIDTH(CODE_W),
        .DEPTH(BANK_WORDS)
      ) u_ram (
        .clk_i  (clk_i),
        .en_i   (en),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wr_code),
        .rdata_o(rd_code[b][k])
      );

      `SGR_ASSERT(one_access, $onehot0({fill_sel, cmp_wr_sel, cmp_wr2_sel, wb_sel, cmp_rd_sel}))
    end
  end

  // READ SELECT
  logic                   cmp_read_q;
  logic [      BUF_W-1:0] cmp_buf_q;
  logic [     BANK_W-1:0] cmp_bank_q;
  logic [    WORD_AW-1:0] cmp_addr_q;
  logic                   wb_read_q;
  logic                   wb_block_q;
  logic [      BUF_W-1:0] wb_buf_q;
  logic [BANK_PAIR_W-1:0] wb_pair_q;
  logic [BANK_PAIR_W-1:0] wb_next_pair_q;
  logic [    WORD_AW-1:0] wb_addr_q;
  logic [    WORD_AW-1:0] wb_next_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_read_q     <= 1'b0;
      wb_read_q      <= 1'b0;
      wb_block_q     <= 1'b0;
      cmp_buf_q      <= '0;
      cmp_bank_q     <= '0;
      cmp_addr_q     <= '0;
      wb_buf_q       <= '0;
      wb_pair_q      <= '0;
      wb_next_pair_q <= '0;
      wb_addr_q      <= '0;
      wb_next_addr_q <= '0;
    end else begin
      cmp_read_q <= cmp_rd_en_i;
      wb_read_q  <= wb_rd_en_i;
      wb_block_q <= wb_rd_en_i && wb_rd_block_i;
      if (cmp_rd_en_i) begin
        cmp_buf_q  <= cmp_rd_buf_i;
        cmp_bank_q <= cmp_rd_bank_i;
        cmp_addr_q <= cmp_rd_addr_i;
      end
      if (wb_rd_en_i) begin
        wb_buf_q       <= wb_rd_buf_i;
        wb_pair_q      <= wb_rd_pair_i;
        wb_next_pair_q <= wb_next_pair;
        wb_addr_q      <= wb_rd_addr_i;
        wb_next_addr_q <= wb_rd_next_addr_i;
      end
    end
  end

  // CODE REGISTER
  // The selected code words are registered ahead of the decoders, because
  // the RAM output already runs through an eighteen-way select.
  logic  [NUM_DECODERS-1:0]                 code_valid_q;
  code_t [NUM_DECODERS-1:0]                 code_q;
  logic  [NUM_DECODERS-1:0][     BUF_W-1:0] code_buf_q;
  logic  [NUM_DECODERS-1:0][ECC_ADDR_W-1:0] code_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_valid_q <= '0;
    end else begin
      code_valid_q <= {{BEAT_WORDS{wb_block_q}}, {BEAT_WORDS{wb_read_q}}, cmp_read_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmp_read_q) begin
      code_q[0]      <= rd_code[cmp_buf_q][cmp_bank_q];
      code_buf_q[0]  <= cmp_buf_q;
      code_addr_q[0] <= {2'(cmp_buf_q), EVENT_BANK_W'(cmp_bank_q), EVENT_WORD_W'(cmp_addr_q)};
    end
    if (wb_read_q) begin
      for (int k = 0; k < BEAT_WORDS; k++) begin
        code_q[k+1] <= rd_code[wb_buf_q][2*wb_pair_q+k];
        code_buf_q[k+1] <= wb_buf_q;
        code_addr_q[k+1] <= {
          2'(wb_buf_q), EVENT_BANK_W'(2 * wb_pair_q + k), EVENT_WORD_W'(wb_addr_q)
        };
      end
    end
    if (wb_block_q) begin
      for (int k = 0; k < BEAT_WORDS; k++) begin
        code_q[BEAT_WORDS+k+1] <= rd_code[wb_buf_q][2*wb_next_pair_q+k];
        code_buf_q[BEAT_WORDS+k+1] <= wb_buf_q;
        code_addr_q[BEAT_WORDS+k+1] <= {
          2'(wb_buf_q), EVENT_BANK_W'(2 * wb_next_pair_q + k), EVENT_WORD_W'(wb_next_addr_q)
        };
      end
    end
  end

  // DECODE
  logic [NUM_DECODERS-1:0][WORD_W-1:0] data;
  logic [NUM_DECODERS-1:0]             single;
  logic [NUM_DECODERS-1:0]             double;

  for (genvar d = 0; d < NUM_DECODERS; d++) begin : g_dec
    sgr_secded_dec #(
      .DATA_W(WORD_W)
    ) u_dec (
      .code_i  (code_q[d]),
      .data_o  (data[d]),
      .single_o(single[d]),
      .double_o(double[d])
    );
  end

  assign cmp_rd_data_o = data[0];
  assign wb_rd_data_o  = data[NUM_DECODERS-1:1];

  // EVENTS
  logic [NUM_DECODERS-1:0] corrected;
  logic [NUM_DECODERS-1:0] uncorrectable;
  logic [  ECC_ADDR_W-1:0] bad_addr;

  assign corrected     = code_valid_q & single;
  assign uncorrectable = code_valid_q & double;

  always_comb begin
    bad_addr = '0;
    for (int d = NUM_DECODERS - 1; d >= 0; d--) begin
      if (uncorrectable[d]) begin
        bad_addr = code_addr_q[d];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_event_o <= '0;
    end else begin
      ecc_event_o.injected      <= (target != '0);
      ecc_event_o.corrected     <= ECC_COUNT_W'($countones(corrected));
      ecc_event_o.uncorrectable <= ECC_COUNT_W'($countones(uncorrectable));
      ecc_event_o.addr          <= bad_addr;
    end
  end

  always_comb begin
    ecc_double_o = '0;
    for (int d = 0; d < NUM_DECODERS; d++) begin
      if (uncorrectable[d]) begin
        ecc_double_o[code_buf_q[d]] = 1'b1;
      end
    end
  end

  // CHECKS
  `SGR_ASSERT_INIT(buffers_legal, NUM_BUFS >= 2 && BUF_W <= 2)
  `SGR_ASSERT_INIT(event_fits, WORD_AW <= EVENT_WORD_W && CODE_W <= (1 << ECC_BIT_W))
  `SGR_ASSERT(fill_not_computed, fill_wr_en_i && cmp_rd_en_i |-> fill_wr_buf_i != cmp_rd_buf_i)
  `SGR_ASSERT(fill_not_written_back, fill_wr_en_i && wb_rd_en_i |-> fill_wr_buf_i != wb_rd_buf_i)
  `SGR_ASSERT(compute_not_written_back, cmp_wr_en_i && wb_rd_en_i |-> cmp_wr_buf_i != wb_rd_buf_i)
  `SGR_ASSERT(second_not_written_back, cmp_wr2_en_i && wb_rd_en_i |-> cmp_wr2_buf_i != wb_rd_buf_i)
  `SGR_ASSERT(second_not_filled, cmp_wr2_en_i && fill_wr_en_i |-> cmp_wr2_buf_i != fill_wr_buf_i)
  `SGR_ASSERT(
      second_bank_differs,
      cmp_wr2_en_i |-> !(cmp_wr_en_i && cmp_wr_buf_i == cmp_wr2_buf_i && cmp_wr_bank_i == cmp_wr2_bank_i) && !(cmp_rd_en_i && cmp_rd_buf_i == cmp_wr2_buf_i && cmp_rd_bank_i == cmp_wr2_bank_i))
  `SGR_ASSERT(second_bank_legal, cmp_wr2_en_i |-> 32'(cmp_wr2_bank_i) < NUM_BANKS)
  `SGR_ASSERT(
      compute_banks_differ,
      cmp_rd_en_i && cmp_wr_en_i && cmp_rd_buf_i == cmp_wr_buf_i |-> cmp_rd_bank_i != cmp_wr_bank_i)
  `SGR_ASSERT(read_bank_legal, cmp_rd_en_i |-> 32'(cmp_rd_bank_i) < NUM_BANKS)
  `SGR_ASSERT(write_bank_legal, cmp_wr_en_i |-> 32'(cmp_wr_bank_i) < NUM_BANKS)
  `SGR_ASSERT(fill_pair_legal, fill_wr_en_i |-> fill_wr_pair_i < 2'd3)
  `SGR_ASSERT(write_back_pair_legal, wb_rd_en_i |-> wb_rd_pair_i < 2'd3)
  `SGR_ASSERT_INIT(counts_fit, NUM_DECODERS < (1 << $bits(ecc_event_o.corrected)))
  `SGR_ASSERT_KNOWN(armed_known, ecc_inject_i.armed)
  `SGR_COVER(single_corrected, corrected != '0)
  `SGR_COVER(double_detected, uncorrectable != '0)

  // INJECTION MASK
  // The register takes bit numbers up to 255, past the end of the word. Every
  // written word must differ from its code in exactly the selected bits that
  // lie inside the word, so such a number flips nothing.
`ifndef SYNTHESIS
  code_t inject_mask;

  always_comb begin
    inject_mask = '0;
    for (int unsigned i = 0; i < CODE_W; i++) begin
      inject_mask[i] = ECC_BIT_W'(i) == ecc_inject_i.bit_a ||
          (ecc_inject_i.two_bits && ECC_BIT_W'(i) == ecc_inject_i.bit_b);
    end
  end

  for (genvar w = 0; w <= BLOCK_WORDS + 1; w++) begin : g_inject_check
    `SGR_ASSERT(inject_flips_word_bits, (stored[w] ^ coded[w]) == (target[w] ? inject_mask : '0))
  end
  `SGR_COVER(inject_past_word, inject_on && 32'(ecc_inject_i.bit_a) >= CODE_W && writes != '0)
`endif

endmodule
