// Three Doppler plane buffers, each two banks of SECDED-coded four-sample words.
module sgr_doppler_planes
  import sgr_pkg::*;
  import sgr_secded_pkg::*;
#(
  parameter  int unsigned NUM_BUFS  = 3,
  parameter  int unsigned BUF_BEATS = LOOPS_MAX * NUM_VCH / 8,
  localparam int unsigned BUF_W     = $clog2(NUM_BUFS),
  localparam int unsigned BEAT_W    = $clog2(BUF_BEATS),
  localparam int unsigned WORD_W    = AXI_DATA_W / 2
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  // FILL WRITES, ONE BEAT ACROSS BOTH BANKS
  input  logic                       fill_wr_en_i,
  input  logic        [   BUF_W-1:0] fill_wr_buf_i,
  input  logic        [  BEAT_W-1:0] fill_wr_addr_i,
  input  beat_t                      fill_wr_data_i,
  // COMPUTE READS AND WRITES, ONE WORD
  input  logic                       cmp_rd_en_i,
  input  logic        [   BUF_W-1:0] cmp_rd_buf_i,
  input  logic                       cmp_rd_bank_i,
  input  logic        [  BEAT_W-1:0] cmp_rd_addr_i,
  output logic        [  WORD_W-1:0] cmp_rd_data_o,   // two cycles after the read
  input  logic                       cmp_wr_en_i,
  input  logic        [   BUF_W-1:0] cmp_wr_buf_i,
  input  logic                       cmp_wr_bank_i,
  input  logic        [  BEAT_W-1:0] cmp_wr_addr_i,
  input  logic        [  WORD_W-1:0] cmp_wr_data_i,
  // WRITE-BACK READS, ONE BEAT ACROSS BOTH BANKS
  input  logic                       wb_rd_en_i,
  input  logic        [   BUF_W-1:0] wb_rd_buf_i,
  input  logic        [  BEAT_W-1:0] wb_rd_addr_i,
  output beat_t                      wb_rd_data_o,    // two cycles after the read
  // ECC
  input  ecc_inject_t                ecc_inject_i,
  output ecc_event_t                 ecc_event_o,
  output logic        [NUM_BUFS-1:0] ecc_double_o     // a double error read from that buffer
);

  `include "sgr_assert.svh"

  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned BANK_W = 3;  // bank field of an event address
  localparam int unsigned CHECK_W = check_width(WORD_W);
  localparam int unsigned CODE_W = WORD_W + CHECK_W;
  localparam int unsigned WORD_ADDR_W = ECC_ADDR_W - BUF_W - BANK_W;
  localparam int unsigned NUM_DECODERS = 3;  // compute word, write-back low and high words

  typedef logic [CODE_W-1:0] code_t;

  // ENCODE
  code_t [NUM_BANKS-1:0] fill_code;
  code_t                 cmp_code;

  for (genvar k = 0; k < NUM_BANKS; k++) begin : g_fill_enc
    sgr_secded_enc #(
      .DATA_W(WORD_W)
    ) u_enc (
      .data_i(fill_wr_data_i[k*WORD_W+:WORD_W]),
      .code_o(fill_code[k])
    );
  end

  sgr_secded_enc #(
    .DATA_W(WORD_W)
  ) u_cmp_enc (
    .data_i(cmp_wr_data_i),
    .code_o(cmp_code)
  );

  // ERROR INJECTION
  // An armed injection goes into one code word, the compute word ahead of the
  // fill words, and is spent until armed drops, so a slow disarm does not hit
  // a second write.
  logic                spent_q;
  logic                inject_on;
  code_t               flip;
  logic  [NUM_BANKS:0] writes;  // fill words, then the compute word
  logic  [NUM_BANKS:0] target;
  code_t [NUM_BANKS:0] coded;
  code_t [NUM_BANKS:0] stored;

  assign inject_on = ecc_inject_i.armed && (ecc_inject_i.continuous || !spent_q);
  assign writes = {cmp_wr_en_i, {NUM_BANKS{fill_wr_en_i}}};
  assign coded = {cmp_code, fill_code};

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
      end else if (cmp_wr_en_i) begin
        target[NUM_BANKS] = 1'b1;
      end else if (fill_wr_en_i) begin
        target[0] = 1'b1;
      end
    end
  end

  for (genvar w = 0; w <= NUM_BANKS; w++) begin : g_inject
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
  code_t [NUM_BUFS-1:0][NUM_BANKS-1:0] rd_code;

  for (genvar b = 0; b < NUM_BUFS; b++) begin : g_buf
    for (genvar k = 0; k < NUM_BANKS; k++) begin : g_bank
      logic               fill_sel;
      logic               cmp_wr_sel;
      logic               wb_sel;
      logic               cmp_rd_sel;
      logic               wr_en;
      logic  [BEAT_W-1:0] wr_addr;
      code_t              wr_code;
      logic               rd_en;
      logic  [BEAT_W-1:0] rd_addr;

      assign fill_sel   = fill_wr_en_i && (fill_wr_buf_i == BUF_W'(b));
      assign cmp_wr_sel = cmp_wr_en_i && (cmp_wr_buf_i == BUF_W'(b)) && (cmp_wr_bank_i == 1'(k));
      assign wb_sel     = wb_rd_en_i && (wb_rd_buf_i == BUF_W'(b));
      assign cmp_rd_sel = cmp_rd_en_i && (cmp_rd_buf_i == BUF_W'(b)) && (cmp_rd_bank_i == 1'(k));

      assign wr_en      = fill_sel || cmp_wr_sel;
      assign wr_addr    = fill_sel ? fill_wr_addr_i : cmp_wr_addr_i;
      assign wr_code    = fill_sel ? stored[k] : stored[NUM_BANKS];
      assign rd_en      = wb_sel || cmp_rd_sel;
      assign rd_addr    = wb_sel ? wb_rd_addr_i : cmp_rd_addr_i;

      sgr_ram_1r1w #(
        .WIDTH(CODE_W),
        .DEPTH(BUF_BEATS)
      ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(rd_code[b][k]),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_code)
      );

      `SGR_ASSERT(one_writer, !(fill_sel && cmp_wr_sel))
      `SGR_ASSERT(one_reader, !(wb_sel && cmp_rd_sel))
    end
  end

  // READ SELECT
  logic              cmp_read_q;
  logic [ BUF_W-1:0] cmp_buf_q;
  logic              cmp_bank_q;
  logic [BEAT_W-1:0] cmp_addr_q;
  logic              wb_read_q;
  logic [ BUF_W-1:0] wb_buf_q;
  logic [BEAT_W-1:0] wb_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_read_q <= 1'b0;
      wb_read_q  <= 1'b0;
      cmp_buf_q  <= '0;
      cmp_bank_q <= 1'b0;
      cmp_addr_q <= '0;
      wb_buf_q   <= '0;
      wb_addr_q  <= '0;
    end else begin
      cmp_read_q <= cmp_rd_en_i;
      wb_read_q  <= wb_rd_en_i;
      if (cmp_rd_en_i) begin
        cmp_buf_q  <= cmp_rd_buf_i;
        cmp_bank_q <= cmp_rd_bank_i;
        cmp_addr_q <= cmp_rd_addr_i;
      end
      if (wb_rd_en_i) begin
        wb_buf_q  <= wb_rd_buf_i;
        wb_addr_q <= wb_rd_addr_i;
      end
    end
  end

  // CODE REGISTER
  // The selected code words are registered ahead of the decoders, because
  // the RAM output already runs through a six-way select.
  logic  [NUM_DECODERS-1:0]                 code_valid_q;
  code_t [NUM_DECODERS-1:0]                 code_q;
  logic  [NUM_DECODERS-1:0][     BUF_W-1:0] code_buf_q;
  logic  [NUM_DECODERS-1:0][ECC_ADDR_W-1:0] code_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_valid_q <= '0;
    end else begin
      code_valid_q <= {{NUM_BANKS{wb_read_q}}, cmp_read_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmp_read_q) begin
      code_q[0]      <= rd_code[cmp_buf_q][cmp_bank_q];
      code_buf_q[0]  <= cmp_buf_q;
      code_addr_q[0] <= {cmp_buf_q, BANK_W'(cmp_bank_q), WORD_ADDR_W'(cmp_addr_q)};
    end
    if (wb_read_q) begin
      for (int k = 0; k < NUM_BANKS; k++) begin
        code_q[k+1]      <= rd_code[wb_buf_q][k];
        code_buf_q[k+1]  <= wb_buf_q;
        code_addr_q[k+1] <= {wb_buf_q, BANK_W'(k), WORD_ADDR_W'(wb_addr_q)};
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
  assign wb_rd_data_o  = {data[2], data[1]};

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
      ecc_event_o.corrected     <= 3'($countones(corrected));
      ecc_event_o.uncorrectable <= 3'($countones(uncorrectable));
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
  `SGR_ASSERT_INIT(buffers_legal, NUM_BUFS >= 2 && BUF_W + BEAT_W <= DEST_W)
  `SGR_ASSERT_INIT(event_fits, BEAT_W <= WORD_ADDR_W && CODE_W <= (1 << ECC_BIT_W))
  `SGR_ASSERT(fill_not_computed, fill_wr_en_i && cmp_rd_en_i |-> fill_wr_buf_i != cmp_rd_buf_i)
  `SGR_ASSERT(fill_not_written_back, fill_wr_en_i && wb_rd_en_i |-> fill_wr_buf_i != wb_rd_buf_i)
  `SGR_ASSERT(compute_not_written_back, cmp_wr_en_i && wb_rd_en_i |-> cmp_wr_buf_i != wb_rd_buf_i)
  `SGR_ASSERT(
      inject_bits_in_word,
      ecc_inject_i.armed |-> 32'(ecc_inject_i.bit_a) < CODE_W && (!ecc_inject_i.two_bits || 32'(ecc_inject_i.bit_b) < CODE_W))
  `SGR_ASSERT_KNOWN(armed_known, ecc_inject_i.armed)
  `SGR_COVER(single_corrected, corrected != '0)
  `SGR_COVER(double_detected, uncorrectable != '0)

endmodule
