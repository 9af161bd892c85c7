// Channel-summed power rows of the Doppler engine, for the power map and CFAR.
module sgr_doppler_power
  import sgr_pkg::*;
#(
  localparam int unsigned LANES = 4
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  frame_ctx_t  [            1:0] ctx_i,
  // PLANE START
  input  logic                          start_i,
  input  logic                          start_half_i,
  input  logic                          start_slot_i,
  input  logic        [    RANGE_W-1:0] start_range_i,
  input  addr_t                         start_addr_i,   // power map row
  output logic        [            1:0] half_free_o,
  // RESULTS
  input  logic                          res_valid_i,
  input  cplx_t       [      LANES-1:0] res_data_i,
  input  logic        [     LOOP_W-1:0] res_bin_i,
  input  logic                          res_first_i,
  input  logic                          res_last_i,
  input  logic                          res_half_i,
  // POWER MAP BURSTS TO THE WRITER
  output logic                          burst_valid_o,
  input  logic                          burst_ready_i,
  output addr_t                         burst_addr_o,
  output logic        [BURST_LEN_W-1:0] burst_len_o,
  output logic                          burst_slot_o,
  output logic                          burst_last_o,   // last burst of the row
  output logic                          beat_valid_o,
  input  logic                          beat_ready_i,
  output beat_t                         beat_o,
  // CELLS TO CFAR
  output logic                          pow_valid_o,
  input  logic                          pow_ready_i,
  output power_beat_t                   pow_o
);

  `include "sgr_assert.svh"

  localparam int unsigned ACC_W = 2 * SAMPLE_W + $clog2(NUM_VCH);
  localparam int unsigned SQUARE_W = 2 * SAMPLE_W - 1;
  localparam int unsigned CELLS_PER_BEAT = AXI_DATA_W / POWER_W;
  localparam int unsigned ROW_BEATS_MAX = LOOPS_MAX / CELLS_PER_BEAT;
  localparam int unsigned RING_DEPTH = 2 * LOOPS_MAX;
  localparam int unsigned ROW_QUEUE = 4;
  localparam int unsigned BURST_QUEUE = 4;
  localparam int unsigned BURST_BYTES = MAX_BURST * AXI_DATA_W / 8;
  localparam int unsigned BURST_DELAY = 2;  // beat queue read latency

  typedef enum logic [1:0] {
    HALF_FREE,
    HALF_ACCUM,
    HALF_FULL,
    HALF_DRAIN
  } half_state_e;

  typedef struct packed {
    logic               slot;
    logic [RANGE_W-1:0] range;
    addr_t              addr;
  } row_desc_t;

  typedef struct packed {
    logic               slot;
    logic [RANGE_W-1:0] range;
    logic               last_row;
  } cell_row_t;

  typedef struct packed {
    addr_t                  addr;
    logic [BURST_LEN_W-1:0] len;
    logic                   slot;
    logic                   last;
  } burst_t;

  half_state_e [1:0] half_state_q;
  row_desc_t   [1:0] half_desc_q;

  // A DDM row has F = L / M cells, so its size is the fold size.
  function automatic logic [NLOG2_W-1:0] row_log2(mimo_e mimo, logic [NLOG2_W-1:0] l_log2,
                                                  logic [2:0] bands);
    return (mimo == MIMO_DDM) ? l_log2 - NLOG2_W'(bands) : l_log2;
  endfunction

  // ACCUMULATE: SQUARES
  function automatic logic [SQUARE_W-1:0] square(logic signed [SAMPLE_W-1:0] value);
    logic signed [2*SAMPLE_W-1:0] wide;
    wide = (2 * SAMPLE_W)'(value);
    return SQUARE_W'(wide * wide);
  endfunction

  logic                                 sq_valid_q;
  logic [ LANES-1:0][1:0][SQUARE_W-1:0] sq_q;
  logic [LOOP_W-1:0]                    sq_bin_q;
  logic                                 sq_first_q;
  logic                                 sq_last_q;
  logic                                 sq_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_valid_q <= 1'b0;
    end else begin
      sq_valid_q <= res_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_valid_i) begin
      for (int k = 0; k < LANES; k++) begin
        sq_q[k][0] <= square(res_data_i[k].i);
        sq_q[k][1] <= square(res_data_i[k].q);
      end
      sq_bin_q   <= res_bin_i;
      sq_first_q <= res_first_i;
      sq_last_q  <= res_last_i;
      sq_half_q  <= res_half_i;
    end
  end

  // ACCUMULATE: MAGNITUDES
  logic                          mag_valid_q;
  logic [ LANES-1:0][SQUARE_W:0] mag_q;
  logic [LOOP_W-1:0]             mag_bin_q;
  logic                          mag_first_q;
  logic                          mag_last_q;
  logic                          mag_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_valid_q <= 1'b0;
    end else begin
      mag_valid_q <= sq_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sq_valid_q) begin
      for (int k = 0; k < LANES; k++) begin
        mag_q[k] <= (SQUARE_W + 1)'(sq_q[k][0]) + (SQUARE_W + 1)'(sq_q[k][1]);
      end
      mag_bin_q   <= sq_bin_q;
      mag_first_q <= sq_first_q;
      mag_last_q  <= sq_last_q;
      mag_half_q  <= sq_half_q;
    end
  end

  // ACCUMULATE: PAIR SUMS
  logic                            pair_valid_q;
  logic [       1:0][SQUARE_W+1:0] pair_q;
  logic [LOOP_W-1:0]               pair_bin_q;
  logic                            pair_first_q;
  logic                            pair_last_q;
  logic                            pair_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
    end else begin
      pair_valid_q <= mag_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mag_valid_q) begin
      pair_q[0]    <= (SQUARE_W + 2)'(mag_q[0]) + (SQUARE_W + 2)'(mag_q[1]);
      pair_q[1]    <= (SQUARE_W + 2)'(mag_q[2]) + (SQUARE_W + 2)'(mag_q[3]);
      pair_bin_q   <= mag_bin_q;
      pair_first_q <= mag_first_q;
      pair_last_q  <= mag_last_q;
      pair_half_q  <= mag_half_q;
    end
  end

  // ACCUMULATE: CHANNEL SUM
  logic              sum_valid_q;
  logic [ ACC_W-1:0] sum_q;
  logic [LOOP_W-1:0] sum_bin_q;
  logic              sum_first_q;
  logic              sum_last_q;
  logic              sum_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= pair_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_valid_q) begin
      sum_q       <= ACC_W'(pair_q[0]) + ACC_W'(pair_q[1]);
      sum_bin_q   <= pair_bin_q;
      sum_first_q <= pair_first_q;
      sum_last_q  <= pair_last_q;
      sum_half_q  <= pair_half_q;
    end
  end

  // ACCUMULATE: FOLD AND ACCUMULATOR READ
  // The lanes give bins in bit-reversed order, so the M bands of fold cell j
  // arrive back to back, band 0 first and band M - 1 last. They are summed
  // here and meet the accumulator once. A TDM row has one band.
  mimo_e                          sum_mimo;
  logic  [NLOG2_W-1:0]            sum_l_log2;
  logic  [        2:0]            sum_bands;
  logic  [NLOG2_W-1:0]            sum_row_log2;
  logic  [ LOOP_W-1:0]            sum_band;
  logic  [ LOOP_W-1:0]            sum_cell;
  logic                           band_first;
  logic                           band_last;
  logic  [  ACC_W-1:0]            fold_sum;
  logic  [  ACC_W-1:0]            fold_q;
  logic  [        1:0][ACC_W-1:0] acc_rd_data;
  logic  [  ACC_W-1:0]            acc_new;

  assign sum_mimo = ctx_i[half_desc_q[sum_half_q].slot].prof.mimo;
  assign sum_l_log2 = ctx_i[half_desc_q[sum_half_q].slot].prof.l_log2;
  assign sum_bands = ctx_i[half_desc_q[sum_half_q].slot].prof.ddm_bands;
  assign sum_row_log2 = row_log2(sum_mimo, sum_l_log2, sum_bands);
  assign sum_band = sum_bin_q >> sum_row_log2;
  assign sum_cell = sum_bin_q & LOOP_W'((1 << sum_row_log2) - 1);
  assign band_first = (sum_band == '0);
  assign band_last = (sum_band == LOOP_W'((1 << (sum_l_log2 - sum_row_log2)) - 1));
  assign fold_sum = band_first ? sum_q : fold_q + sum_q;

  always_ff @(posedge clk_i) begin
    if (sum_valid_q) begin
      fold_q <= fold_sum;
    end
  end

  // ACCUMULATE: ADD AND WRITE
  logic              acc_valid_q;
  logic [ ACC_W-1:0] acc_fold_q;
  logic [LOOP_W-1:0] acc_cell_q;
  logic              acc_first_q;
  logic              acc_last_q;
  logic              acc_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q <= 1'b0;
    end else begin
      acc_valid_q <= sum_valid_q && band_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_valid_q && band_last) begin
      acc_fold_q  <= fold_sum;
      acc_cell_q  <= sum_cell;
      acc_first_q <= sum_first_q;
      acc_last_q  <= sum_last_q;
      acc_half_q  <= sum_half_q;
    end
  end

  // The first channel group writes its sum without reading, so no clear pass
  // is needed between planes.
  assign acc_new = acc_first_q ? acc_fold_q : acc_rd_data[acc_half_q] + acc_fold_q;

  // DRAIN
  logic                               half_start;
  logic                               drain_half_q;
  logic                               drain_active_q;
  logic [                 LOOP_W-1:0] drain_idx_q;
  logic [                 LOOP_W-1:0] drain_last_idx;
  logic                               drain_read;
  logic                               drain_done;
  logic [   $clog2(RING_DEPTH+1)-1:0] ring_count;
  logic                               row_in_ready;
  logic [$clog2(ROW_BEATS_MAX+1)-1:0] beat_count;
  logic [  $clog2(BURST_QUEUE+1)-1:0] burst_count;
  logic [                   LOOP_W:0] drain_loops;
  logic [                NLOG2_W-1:0] drain_l_log2;
  logic [                        4:0] drain_shift;
  logic [            BURST_DELAY-1:0] burst_delay_q;

  assign drain_l_log2 = row_log2(
      ctx_i[half_desc_q[drain_half_q].slot].prof.mimo,
      ctx_i[half_desc_q[drain_half_q].slot].prof.l_log2,
      ctx_i[half_desc_q[drain_half_q].slot].prof.ddm_bands
  );
  assign drain_shift = ctx_i[half_desc_q[drain_half_q].slot].prof.power_shift;
  assign drain_loops = (LOOP_W + 1)'(1) << drain_l_log2;
  assign drain_last_idx = LOOP_W'(drain_loops - 1'b1);

  // A row starts only when the ring, the beat queue and the burst queue can
  // take all of it, so a stalled CFAR never stops a row half way.
  assign half_start = !drain_active_q && (half_state_q[drain_half_q] == HALF_FULL) &&
      (32'(ring_count) + 32'(drain_loops) <= RING_DEPTH) && row_in_ready &&
      (32'(beat_count) + 32'(drain_loops) / CELLS_PER_BEAT <= ROW_BEATS_MAX) &&
      (32'(burst_count) + 32'($countones(
      burst_delay_q
  )) + 2 <= BURST_QUEUE);
  assign drain_read = drain_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_active_q <= 1'b0;
      drain_idx_q    <= '0;
    end else if (half_start) begin
      drain_active_q <= 1'b1;
      drain_idx_q    <= '0;
    end else if (drain_read) begin
      drain_idx_q <= drain_idx_q + 1'b1;
      if (drain_idx_q == drain_last_idx) begin
        drain_active_q <= 1'b0;
      end
    end
  end

  // ACCUMULATOR HALVES
  for (genvar h = 0; h < 2; h++) begin : g_half
    logic              acc_rd;
    logic              drain_rd;
    logic              rd_en;
    logic [LOOP_W-1:0] rd_addr;
    logic              wr_en;

    assign acc_rd   = sum_valid_q && band_last && !sum_first_q && (sum_half_q == 1'(h));
    assign drain_rd = drain_read && (drain_half_q == 1'(h));
    assign rd_en    = acc_rd || drain_rd;
    assign rd_addr  = drain_rd ? drain_idx_q : sum_cell;
    assign wr_en    = acc_valid_q && (acc_half_q == 1'(h));

    sgr_ram_1r1w #(
      .WIDTH(ACC_W),
      .DEPTH(LOOPS_MAX)
    ) u_acc (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(acc_rd_data[h]),
      .wr_en_i  (wr_en),
      .wr_addr_i(acc_cell_q),
      .wr_data_i(acc_new)
    );

    `SGR_ASSERT(one_reader, !(acc_rd && drain_rd))
    `SGR_ASSERT(accumulate_only_in_accum, wr_en |-> half_state_q[h] == HALF_ACCUM)
  end

  // DRAIN: SHIFT
  logic              shift_valid_q;
  logic              shift_last_q;
  logic [LOOP_W-1:0] shift_idx_q;
  logic [ ACC_W-1:0] shifted_q;
  logic              read_valid_q;
  logic              read_last_q;
  logic [LOOP_W-1:0] read_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q  <= 1'b0;
      shift_valid_q <= 1'b0;
    end else begin
      read_valid_q  <= drain_read;
      shift_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (drain_read) begin
      read_last_q <= (drain_idx_q == drain_last_idx);
      read_idx_q  <= drain_idx_q;
    end
    if (read_valid_q) begin
      shifted_q    <= acc_rd_data[drain_half_q] >> drain_shift;
      shift_last_q <= read_last_q;
      shift_idx_q  <= read_idx_q;
    end
  end

  // DRAIN: SATURATE AND PACK
  logic   [                      POWER_W-1:0]              cell_power;
  logic   [               CELLS_PER_BEAT-2:0][POWER_W-1:0] pack_q;
  logic   [       $clog2(CELLS_PER_BEAT)-1:0]              cell_pos;
  logic                                                    beat_push;
  logic                                                    burst_push;
  logic   [LOOP_W-$clog2(CELLS_PER_BEAT)-1:0]              beat_idx;
  logic   [            $clog2(MAX_BURST)-1:0]              beat_in_burst;
  burst_t                                                  burst_in;
  logic                                                    ring_in_ready;
  logic                                                    beat_in_ready;
  logic                                                    burst_in_ready;

  assign cell_power = (shifted_q[ACC_W-1:POWER_W] != '0) ? '1 : shifted_q[POWER_W-1:0];
  assign cell_pos = shift_idx_q[$clog2(CELLS_PER_BEAT)-1:0];
  assign beat_idx = shift_idx_q[LOOP_W-1:$clog2(CELLS_PER_BEAT)];
  assign beat_in_burst = beat_idx[$clog2(MAX_BURST)-1:0];
  assign beat_push = shift_valid_q && (cell_pos == '1);
  assign burst_push = beat_push && (shift_last_q || (beat_in_burst == '1));
  assign drain_done = shift_valid_q && shift_last_q;

  always_ff @(posedge clk_i) begin
    if (shift_valid_q && (cell_pos != '1)) begin
      pack_q[cell_pos] <= cell_power;
    end
  end

  always_comb begin
    burst_in = '0;
    burst_in.addr = half_desc_q[drain_half_q].addr +
        (addr_t'(beat_idx) >> $clog2(MAX_BURST)) * addr_t'(BURST_BYTES);
    burst_in.len = beat_in_burst;
    burst_in.slot = half_desc_q[drain_half_q].slot;
    burst_in.last = shift_last_q;
  end

  sgr_fifo #(
    .WIDTH(AXI_DATA_W),
    .DEPTH(ROW_BEATS_MAX)
  ) u_beats (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (beat_push),
    .in_ready_o (beat_in_ready),
    .in_data_i  ({cell_power, pack_q}),
    .out_valid_o(beat_valid_o),
    .out_ready_i(beat_ready_i),
    .out_data_o (beat_o),
    .count_o    (beat_count)
  );

  // A burst is offered only when its first beat can leave the beat queue.
  // The queue sits behind a RAM with a two-cycle read, and a one-beat row
  // (F = 8) pushes its beat and its burst in the same cycle.
  burst_t [BURST_DELAY-1:0] burst_held_q;
  logic                     burst_out_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_delay_q <= '0;
    end else begin
      burst_delay_q <= {burst_delay_q[BURST_DELAY-2:0], burst_push};
    end
  end

  always_ff @(posedge clk_i) begin
    burst_held_q <= {burst_held_q[BURST_DELAY-2:0], burst_in};
  end

  assign burst_out_push = burst_delay_q[BURST_DELAY-1];

  burst_t burst_out;

  sgr_fifo #(
    .WIDTH($bits(burst_t)),
    .DEPTH(BURST_QUEUE)
  ) u_bursts (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (burst_out_push),
    .in_ready_o (burst_in_ready),
    .in_data_i  (burst_held_q[BURST_DELAY-1]),
    .out_valid_o(burst_valid_o),
    .out_ready_i(burst_ready_i),
    .out_data_o (burst_out),
    .count_o    (burst_count)
  );

  assign burst_addr_o = burst_out.addr;
  assign burst_len_o  = burst_out.len;
  assign burst_slot_o = burst_out.slot;
  assign burst_last_o = burst_out.last;

  // HALF STATES
  for (genvar h = 0; h < 2; h++) begin : g_state
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        half_state_q[h] <= HALF_FREE;
      end else if (start_i && (start_half_i == 1'(h))) begin
        half_state_q[h] <= HALF_ACCUM;
      end else if (acc_valid_q && acc_last_q && (acc_half_q == 1'(h))) begin
        half_state_q[h] <= HALF_FULL;
      end else if (half_start && (drain_half_q == 1'(h))) begin
        half_state_q[h] <= HALF_DRAIN;
      end else if (drain_done && (drain_half_q == 1'(h))) begin
        half_state_q[h] <= HALF_FREE;
      end
    end

    always_ff @(posedge clk_i) begin
      if (start_i && (start_half_i == 1'(h))) begin
        half_desc_q[h].slot  <= start_slot_i;
        half_desc_q[h].range <= start_range_i;
        half_desc_q[h].addr  <= start_addr_i;
      end
    end

    assign half_free_o[h] = (half_state_q[h] == HALF_FREE);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_half_q <= 1'b0;
    end else if (drain_done) begin
      drain_half_q <= !drain_half_q;
    end
  end

  // CFAR ROWS
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [$clog2(ROW_QUEUE+1)-1:0] row_count;  // row_in_ready covers it
  /* verilator lint_on UNUSEDSIGNAL */
  cell_row_t                           row_in;
  cell_row_t                           row_out;
  logic                                row_valid;
  logic                                cell_valid;
  logic      [            POWER_W-1:0] cell_out;
  logic                                pow_fire;
  logic      [             LOOP_W-1:0] out_idx_q;
  logic      [            NLOG2_W-1:0] out_l_log2;

  assign row_in.slot = half_desc_q[drain_half_q].slot;
  assign row_in.range = half_desc_q[drain_half_q].range;
  assign row_in.last_row = (32'(half_desc_q[drain_half_q].range) ==
      (32'(1) << ctx_i[half_desc_q[drain_half_q].slot].prof.n_log2) - 1);

  sgr_fifo #(
    .WIDTH($bits(cell_row_t)),
    .DEPTH(ROW_QUEUE)
  ) u_rows (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (half_start),
    .in_ready_o (row_in_ready),
    .in_data_i  (row_in),
    .out_valid_o(row_valid),
    .out_ready_i(pow_fire && pow_o.last_bin),
    .out_data_o (row_out),
    .count_o    (row_count)
  );

  sgr_fifo #(
    .WIDTH(POWER_W),
    .DEPTH(RING_DEPTH)
  ) u_ring (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (shift_valid_q),
    .in_ready_o (ring_in_ready),
    .in_data_i  (cell_power),
    .out_valid_o(cell_valid),
    .out_ready_i(pow_fire),
    .out_data_o (cell_out),
    .count_o    (ring_count)
  );

  assign out_l_log2 = row_log2(
      ctx_i[row_out.slot].prof.mimo,
      ctx_i[row_out.slot].prof.l_log2,
      ctx_i[row_out.slot].prof.ddm_bands
  );
  assign pow_valid_o = cell_valid && row_valid;
  assign pow_fire = pow_valid_o && pow_ready_i;

  always_comb begin
    pow_o          = '0;
    pow_o.frame    = ctx_i[row_out.slot].frame;
    pow_o.slot     = row_out.slot;
    pow_o.range    = row_out.range;
    pow_o.doppler  = out_idx_q;
    pow_o.last_bin = (32'(out_idx_q) == (32'(1) << out_l_log2) - 1);
    pow_o.last_row = row_out.last_row;
    pow_o.power    = cell_out;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_idx_q <= '0;
    end else if (pow_fire) begin
      out_idx_q <= pow_o.last_bin ? '0 : out_idx_q + 1'b1;
    end
  end

  // CHECKS
  `SGR_ASSERT_INIT(loops_whole_beats, LOOPS_MIN % CELLS_PER_BEAT == 0)
  `SGR_COVER(
      row_waits_for_ring,
      half_state_q[drain_half_q] == HALF_FULL && !drain_active_q && 32'(ring_count) + 32'(drain_loops) > RING_DEPTH)
  `SGR_ASSERT(last_result_ends_fold, sum_valid_q && sum_last_q |-> band_last)
  `SGR_COVER(fold_of_sixteen_bands,
             sum_valid_q && band_last && !band_first && sum_mimo == MIMO_DDM && sum_bands == 3'd4)
  `SGR_ASSERT(start_on_free_half, start_i |-> half_state_q[start_half_i] == HALF_FREE)
  `SGR_ASSERT(ring_never_full, shift_valid_q |-> ring_in_ready)
  `SGR_ASSERT(beats_never_full, beat_push |-> beat_in_ready)
  `SGR_ASSERT(bursts_never_full, burst_out_push |-> burst_in_ready)
  `SGR_ASSERT(burst_after_its_beat, burst_valid_o |-> beat_valid_o)
  `SGR_ASSERT(cell_has_row, cell_valid |-> row_valid)
  `SGR_ASSERT(pow_held, pow_valid_o && !pow_ready_i |=> pow_valid_o && $stable(pow_o))
  `SGR_ASSERT_KNOWN(pow_valid_known, pow_valid_o)

endmodule
