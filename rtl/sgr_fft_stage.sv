// Radix-2^2 delay-feedback stage: two butterflies and the twiddle multiplier.
`include "sgr_assert.svh"

module sgr_fft_stage
  import sgr_pkg::*;
#(
  parameter int unsigned SPAN_LOG2          = 10,    // log2 of the largest span of the stage
  parameter int unsigned MAX_LOG2           = 10,    // log2 of the largest transform
  parameter int unsigned SCALE_W            = 11,    // scaling bits, one per butterfly of the lane
  parameter int unsigned SCALE_LSB          = 0,     // scaling bit of the first butterfly
  parameter bit          RADIX2             = 1'b0,  // one butterfly, no -j, no twiddles
  parameter int unsigned RAM_MIN_DEPTH      = 32,    // shortest delay line placed in a RAM
  parameter int unsigned NUM_CHANNELS       = 1,     // channels in lockstep on one control
  parameter bit          ONE_PORT           = 1'b0,  // long lines on one one-port RAM each
  parameter int unsigned ONE_PORT_MIN_DEPTH = 128    // shortest line on the shared RAM
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     en_i,         // lane advance
  // CONFIGURATION, CHANGED ONLY WHILE THE LANE IS EMPTY
  input  logic  [    MAX_LOG2-1:0] size_mask_i,  // transform size minus one
  input  logic                     active_i,
  input  logic                     half_i,       // span is half the largest
  // INPUT
  input  logic                     in_valid_i,   // low for fill samples
  input  cplx_t [NUM_CHANNELS-1:0] in_data_i,
  input  logic  [NUM_CHANNELS-1:0] in_ovf_i,     // a clip went into this sample
  input  logic  [     SCALE_W-1:0] in_scale_i,
  // OUTPUT
  output logic                     out_valid_o,
  output cplx_t [NUM_CHANNELS-1:0] out_data_o,
  output logic  [NUM_CHANNELS-1:0] out_ovf_o,
  output logic  [     SCALE_W-1:0] out_scale_o
);

  localparam int unsigned NUM_BFLY = RADIX2 ? 1 : 2;
  localparam bit TWIDDLE = !RADIX2 && (SPAN_LOG2 > 2);
  localparam int unsigned WORD_W = $bits(cplx_t) + 1;  // sample and its clip flag
  localparam int unsigned BFLY_W = SAMPLE_W + 2;

  typedef struct packed {
    logic  ovf;
    cplx_t data;
  } word_t;

  typedef word_t [NUM_CHANNELS-1:0] step_t;

  function automatic logic [SAMPLE_W:0] scale_sat(logic signed [BFLY_W-1:0] value, logic scale);
    logic signed [BFLY_W-1:0] scaled;
    scaled = scale ? (value + $signed(BFLY_W'(value[1]))) >>> 1 : value;
    if (scaled > BFLY_W'(32767)) begin
      return {1'b1, 16'h7fff};
    end
    if (scaled < -BFLY_W'(32768)) begin
      return {1'b1, 16'h8000};
    end
    return {1'b0, scaled[SAMPLE_W-1:0]};
  endfunction

  // LINKS BETWEEN BUTTERFLIES
  logic                link_valid[NUM_BFLY+1];
  step_t               link_word [NUM_BFLY+1];
  logic  [SCALE_W-1:0] link_scale[NUM_BFLY+1];

  assign link_valid[0] = in_valid_i;
  assign link_scale[0] = in_scale_i;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_link
    assign link_word[0][c] = '{ovf: in_ovf_i[c], data: in_data_i[c]};
  end

  // BUTTERFLIES
  for (genvar b = 0; b < NUM_BFLY; b++) begin : g_bfly
    localparam int unsigned DELAY_LOG2 = SPAN_LOG2 - 1 - b;
    localparam int unsigned DEPTH = 1 << DELAY_LOG2;
    localparam int unsigned HALF_TAP = (DEPTH > 1) ? DEPTH / 2 - 1 : 0;
    localparam int unsigned HELD_W = $clog2(DEPTH + 1);
    localparam bit ROTATE = (b == 1);
    localparam bit USE_ONE_PORT = ONE_PORT && DEPTH >= ONE_PORT_MIN_DEPTH;
    localparam bit USE_RAM = DEPTH >= RAM_MIN_DEPTH;

    logic in_valid;
    step_t in_word;
    logic [MAX_LOG2-1:0] pos;
    logic [MAX_LOG2-1:0] pos_q;
    logic prev_valid_q;
    logic first;
    logic [$clog2(MAX_LOG2)-1:0] phase_bit;
    logic second;
    logic rotate;
    logic [HELD_W-1:0] held_q;  // valid differences waiting in the delay line
    logic [HELD_W-1:0] held_d;
    logic [SCALE_W-1:0] scale_q;
    step_t line_in;
    step_t line_out;
    step_t sums;
    step_t diffs;
    logic out_valid_d;
    logic out_valid_q;
    step_t out_word_d;
    step_t out_word_q;

    assign in_valid = link_valid[b];
    assign in_word = link_word[b];

    // POSITION
    // A valid sample after fill starts a transform, which realigns the block
    // counter after a drain that was cut short.
    assign pos = (in_valid && !prev_valid_q) ? '0 : pos_q;
    assign first = in_valid && (pos == '0);
    assign phase_bit = $bits(phase_bit)'((half_i && DELAY_LOG2 > 0) ? DELAY_LOG2 - 1 : DELAY_LOG2);
    assign second = pos[phase_bit];

    if (ROTATE) begin : g_rotate
      assign rotate = pos[phase_bit+1];
    end else begin : g_plain
      assign rotate = 1'b0;
    end

    // ARITHMETIC
    logic scale;

    assign scale = scale_q[SCALE_LSB+b];

    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
      logic signed [BFLY_W-1:0] a_i;
      logic signed [BFLY_W-1:0] a_q;
      logic signed [BFLY_W-1:0] b_i;
      logic signed [BFLY_W-1:0] b_q;
      logic [SAMPLE_W:0] sum_i;
      logic [SAMPLE_W:0] sum_q;
      logic [SAMPLE_W:0] diff_i;
      logic [SAMPLE_W:0] diff_q;
      logic flag;

      assign a_i = BFLY_W'(line_out[c].data.i);
      assign a_q = BFLY_W'(line_out[c].data.q);
      assign b_i = rotate ? BFLY_W'(in_word[c].data.q) : BFLY_W'(in_word[c].data.i);
      assign b_q = rotate ? -BFLY_W'(in_word[c].data.i) : BFLY_W'(in_word[c].data.q);
      assign sum_i = scale_sat(a_i + b_i, scale);
      assign sum_q = scale_sat(a_q + b_q, scale);
      assign diff_i = scale_sat(a_i - b_i, scale);
      assign diff_q = scale_sat(a_q - b_q, scale);
      assign flag = line_out[c].ovf || in_word[c].ovf ||
          sum_i[SAMPLE_W] || sum_q[SAMPLE_W] || diff_i[SAMPLE_W] || diff_q[SAMPLE_W];
      assign sums[c] = '{ovf: flag, data: '{q: sum_q[SAMPLE_W-1:0], i: sum_i[SAMPLE_W-1:0]}};
      assign diffs[c] = '{ovf: flag, data: '{q: diff_q[SAMPLE_W-1:0], i: diff_i[SAMPLE_W-1:0]}};
    end

    // DATA ROUTING
    always_comb begin
      held_d = held_q;
      if (!active_i) begin
        out_valid_d = in_valid;
        out_word_d = in_word;
        line_in = in_word;
      end else if (!second) begin
        out_valid_d = (held_q != '0);
        out_word_d = line_out;
        line_in = in_word;
        if (held_q != '0) begin
          held_d = held_q - HELD_W'(1);
        end
      end else begin
        out_valid_d = in_valid;
        out_word_d = sums;
        line_in = diffs;
        if (in_valid) begin
          held_d = held_q + HELD_W'(1);
        end
      end
    end

    // DELAY LINE
    if (USE_ONE_PORT) begin : g_one_port
      sgr_fft_line #(
        .WIDTH($bits(step_t)),
        .DEPTH(DEPTH)
      ) u_line (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (en_i),
        .half_i(half_i),
        .in_i  (line_in),
        .out_o (line_out)
      );

    end else if (USE_RAM) begin : g_ram
      logic [DELAY_LOG2-1:0] ptr_q;
      logic [DELAY_LOG2-1:0] ptr_mask;
      logic [DELAY_LOG2-1:0] wr_addr;
      logic [DELAY_LOG2-1:0] ptr_next;

      // The read is issued one step ahead, for the address the next step writes.
      assign ptr_mask = half_i ? DELAY_LOG2'(DEPTH / 2 - 1) : DELAY_LOG2'(DEPTH - 1);
      assign wr_addr  = ptr_q & ptr_mask;
      assign ptr_next = (wr_addr + DELAY_LOG2'(1)) & ptr_mask;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          ptr_q <= '0;
        end else if (en_i) begin
          ptr_q <= ptr_next;
        end
      end

      // One RAM per channel keeps lines of up to 4,096 bits in flops.
      for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
        sgr_ram_1r1w #(
          .WIDTH(WORD_W),
          .DEPTH(DEPTH)
        ) u_line (
          .clk_i    (clk_i),
          .rd_en_i  (en_i),
          .rd_addr_i(ptr_next),
          .rd_data_o(line_out[c]),
          .wr_en_i  (en_i),
          .wr_addr_i(wr_addr),
          .wr_data_i(line_in[c])
        );
      end

    end else begin : g_flops
      step_t line_q[DEPTH];

      always_ff @(posedge clk_i) begin
        if (en_i) begin
          line_q[0] <= line_in;
          for (int unsigned k = 1; k < DEPTH; k++) begin
            line_q[k] <= line_q[k-1];
          end
        end
      end

      assign line_out = half_i ? line_q[HALF_TAP] : line_q[DEPTH-1];
    end

    // REGISTERS
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pos_q <= '0;
        prev_valid_q <= 1'b0;
        held_q <= '0;
        scale_q <= '0;
        out_valid_q <= 1'b0;
      end else if (en_i) begin
        pos_q <= (pos + MAX_LOG2'(1)) & size_mask_i;
        prev_valid_q <= in_valid;
        held_q <= held_d;
        if (first) begin
          scale_q <= link_scale[b];
        end
        out_valid_q <= out_valid_d;
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        out_word_q <= out_word_d;
      end
    end

    assign link_valid[b+1] = out_valid_q;
    assign link_word[b+1]  = out_word_q;
    assign link_scale[b+1] = scale_q;

    // CHECKS
    logic sums_start;

    assign sums_start = second && ((pos & ((MAX_LOG2'(1) << phase_bit) - MAX_LOG2'(1))) == '0);

    `SGR_ASSERT(held_in_range, 32'(held_q) <= (DEPTH >> (half_i ? 1 : 0)))
    `SGR_ASSERT(line_empty_at_sums, en_i && active_i && in_valid && sums_start |-> held_q == '0)
    `SGR_ASSERT(ends_on_boundary, en_i && prev_valid_q && !in_valid |-> pos_q == '0)
  end

  // TWIDDLES
  if (TWIDDLE) begin : g_twiddle
    localparam int unsigned CMUL_LATENCY = 3;

    logic in_valid;
    step_t in_word;
    logic [MAX_LOG2-1:0] pos;
    logic [MAX_LOG2-1:0] pos_q;
    logic prev_valid_q;
    logic first;
    logic [SCALE_W-1:0] scale_q;

    assign in_valid = link_valid[NUM_BFLY];
    assign in_word = link_word[NUM_BFLY];
    assign pos = (in_valid && !prev_valid_q) ? '0 : pos_q;
    assign first = in_valid && (pos == '0);

    // EXPONENT
    // Quarter k of a span takes exponent i * e with e = 0, 2, 1, 3, in units
    // of 1024 / span. The ROM holds every (1024 / 2^SPAN_LOG2)-th entry, so a
    // half span doubles the address.
    logic [SPAN_LOG2-1:0] local_pos;
    logic [SPAN_LOG2-1:0] step_mask;
    logic [SPAN_LOG2-1:0] step;
    logic [1:0] quarter;
    logic [SPAN_LOG2-1:0] product;
    logic [SPAN_LOG2-1:0] addr_d;

    assign local_pos = pos[SPAN_LOG2-1:0];
    assign quarter = half_i ? local_pos[SPAN_LOG2-2-:2] : local_pos[SPAN_LOG2-1-:2];
    assign step_mask = half_i ? SPAN_LOG2'((1 << (SPAN_LOG2 - 3)) - 1) :
        SPAN_LOG2'((1 << (SPAN_LOG2 - 2)) - 1);
    assign step = local_pos & step_mask;

    always_comb begin
      case (quarter)
        2'd1: product = step << 1;
        2'd2: product = step;
        2'd3: product = step + (step << 1);
        default: product = '0;
      endcase
    end

    assign addr_d = active_i ? (half_i ? product << 1 : product) : '0;

    // PIPELINE
    logic [SPAN_LOG2-1:0] addr_q;
    logic addr_valid_q;
    step_t addr_word_q;
    logic rom_valid_q;
    step_t rom_word_q;
    cplx_t twiddle;
    logic [CMUL_LATENCY-1:0] mul_valid_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pos_q <= '0;
        prev_valid_q <= 1'b0;
        scale_q <= '0;
        addr_valid_q <= 1'b0;
        rom_valid_q <= 1'b0;
        mul_valid_q <= '0;
      end else if (en_i) begin
        pos_q <= (pos + MAX_LOG2'(1)) & size_mask_i;
        prev_valid_q <= in_valid;
        if (first) begin
          scale_q <= link_scale[NUM_BFLY];
        end
        addr_valid_q <= in_valid;
        rom_valid_q  <= addr_valid_q;
        mul_valid_q  <= {mul_valid_q[CMUL_LATENCY-2:0], rom_valid_q};
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        addr_q <= addr_d;
        addr_word_q <= in_word;
        rom_word_q <= addr_word_q;
      end
    end

    sgr_fft_twiddle_rom #(
      .SIZE_LOG2(SPAN_LOG2)
    ) u_rom (
      .clk_i (clk_i),
      .en_i  (en_i),
      .addr_i(addr_q),
      .data_o(twiddle)
    );

    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
      logic [CMUL_LATENCY-1:0] mul_ovf_q;
      logic product_ovf;

      always_ff @(posedge clk_i) begin
        if (en_i) begin
          mul_ovf_q <= {mul_ovf_q[CMUL_LATENCY-2:0], rom_word_q[c].ovf};
        end
      end

      sgr_cmul #(
        .SHIFT(14)
      ) u_cmul (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (en_i),
        .a_i   (rom_word_q[c].data),
        .b_i   (twiddle),
        .p_o   (out_data_o[c]),
        .ovf_o (product_ovf)
      );

      assign out_ovf_o[c] = mul_ovf_q[CMUL_LATENCY-1] || product_ovf;
    end

    assign out_valid_o = mul_valid_q[CMUL_LATENCY-1];
    assign out_scale_o = scale_q;

    `SGR_ASSERT(ends_on_boundary, en_i && prev_valid_q && !in_valid |-> pos_q == '0)

  end else begin : g_no_twiddle
    assign out_valid_o = link_valid[NUM_BFLY];
    assign out_scale_o = link_scale[NUM_BFLY];

    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
      assign out_data_o[c] = link_word[NUM_BFLY][c].data;
      assign out_ovf_o[c]  = link_word[NUM_BFLY][c].ovf;
    end
  end

  // CHECKS
  `SGR_ASSERT_INIT(span_legal,
                   SPAN_LOG2 >= 1 && SPAN_LOG2 <= MAX_LOG2 && (!RADIX2 || SPAN_LOG2 == 1))
  `SGR_ASSERT_INIT(scale_fits, SCALE_LSB + NUM_BFLY <= SCALE_W)
  `SGR_ASSERT_INIT(channels_legal, NUM_CHANNELS >= 1)
  `SGR_ASSERT_KNOWN(en_known, en_i)
  `SGR_ASSERT_KNOWN(out_valid_known, out_valid_o)

endmodule
