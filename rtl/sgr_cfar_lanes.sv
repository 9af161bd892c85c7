// CFAR column reads and the two selection lanes of the range test.
module sgr_cfar_lanes
  import sgr_pkg::*;
#(
  parameter  int unsigned SLOTS  = 42,
  localparam int unsigned RANK_W = $clog2(SLOTS + 1),
  localparam int unsigned WORD_W = $clog2(LOOPS_MAX / 2)
) (
  input logic clk_i,
  input logic rst_ni,
  // ROW START
  input logic start_i,
  input logic [WORD_W:0] words_i,  // cells in the row / 2
  input logic [SLOTS-1:0] mask_i,  // training slots of the row
  input logic [RANK_W-1:0] rank_i,
  output logic idle_o,  // every column read of the row issued
  // COLUMN READS
  output logic col_en_o,
  output logic [WORD_W-1:0] col_word_o,
  input logic [SLOTS-1:0][1:0][POWER_W-1:0] col_data_i,
  // ORDER STATISTICS, EVEN CELL IN ELEMENT 0
  output logic x_valid_o,
  input logic x_ready_i,
  output logic [1:0][POWER_W-1:0] x_o
);

  `include "sgr_assert.svh"

  localparam int unsigned STEPS = 11;  // three-bit digits of a 33-bit value
  localparam int unsigned STEP_W = $clog2(STEPS);
  localparam int unsigned X_DEPTH = 4;
  localparam int unsigned X_COUNT_W = $clog2(X_DEPTH + 1);

  // ROW
  logic [     WORD_W:0] word_q;
  logic [     WORD_W:0] words_q;
  logic [    SLOTS-1:0] mask_q;
  logic [   RANK_W-1:0] rank_q;

  // COLUMN PIPELINE
  logic                 col_valid_q1;
  logic                 col_valid_q2;
  logic [    SLOTS-1:0] col_mask_q1;
  logic [    SLOTS-1:0] col_mask_q2;
  logic [   RANK_W-1:0] col_rank_q1;
  logic [   RANK_W-1:0] col_rank_q2;

  // LANES
  logic                 busy_q;
  logic [   STEP_W-1:0] step_q;
  logic                 last_step;

  logic [X_COUNT_W-1:0] x_count;
  logic                 x_push;
  logic                 x_in_ready;
  logic                 credit;
  logic                 lanes_free;

  // The next column is read two cycles before the lanes finish, so it loads
  // at the edge where the last digit of the current one is taken.
  assign last_step = busy_q && (32'(step_q) == STEPS - 1);
  assign lanes_free = !col_valid_q1 && !col_valid_q2 && (!busy_q || (32'(step_q) == STEPS - 3));
  assign credit = (32'(col_valid_q1) + 32'(col_valid_q2) + 32'(busy_q) + 32'(x_count)) < X_DEPTH;
  assign idle_o = (word_q == words_q);
  assign col_en_o = !idle_o && lanes_free && credit;
  assign col_word_o = WORD_W'(word_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q       <= '0;
      words_q      <= '0;
      mask_q       <= '0;
      rank_q       <= '0;
      col_valid_q1 <= 1'b0;
      col_valid_q2 <= 1'b0;
      col_mask_q1  <= '0;
      col_mask_q2  <= '0;
      col_rank_q1  <= '0;
      col_rank_q2  <= '0;
      busy_q       <= 1'b0;
      step_q       <= '0;
    end else begin
      if (start_i) begin
        word_q  <= '0;
        words_q <= words_i;
        mask_q  <= mask_i;
        rank_q  <= rank_i;
      end else if (col_en_o) begin
        word_q <= word_q + 1'b1;
      end

      col_valid_q1 <= col_en_o;
      col_valid_q2 <= col_valid_q1;
      if (col_en_o) begin
        col_mask_q1 <= mask_q;
        col_rank_q1 <= rank_q;
      end
      col_mask_q2 <= col_mask_q1;
      col_rank_q2 <= col_rank_q1;

      if (col_valid_q2) begin
        busy_q <= 1'b1;
        step_q <= '0;
      end else if (last_step) begin
        busy_q <= 1'b0;
      end else if (busy_q) begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  // SELECTION LANES
  logic [1:0][POWER_W-1:0] lane_value;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    logic [SLOTS-1:0][POWER_W-1:0] lane_column;

    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      assign lane_column[slot] = col_data_i[slot][lane];
    end

    sgr_cfar_select #(
      .SLOTS(SLOTS)
    ) u_select (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  (col_valid_q2),
      .values_i(lane_column),
      .mask_i  (col_mask_q2),
      .rank_i  (col_rank_q2),
      .step_i  (busy_q),
      .value_o (lane_value[lane])
    );
  end

  // RESULT FIFO
  assign x_push = last_step;

  sgr_fifo #(
    .WIDTH(2 * POWER_W),
    .DEPTH(X_DEPTH)
  ) u_x_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (x_push),
    .in_ready_o (x_in_ready),
    .in_data_i  (lane_value),
    .out_valid_o(x_valid_o),
    .out_ready_i(x_ready_i),
    .out_data_o (x_o),
    .count_o    (x_count)
  );

  // ASSERTIONS
  `SGR_ASSERT(x_push_has_room, x_push |-> x_in_ready)
  `SGR_ASSERT(start_when_idle, start_i |-> idle_o && !col_en_o)
  `SGR_ASSERT(load_on_free_lanes, col_valid_q2 |-> !busy_q || last_step)
  `SGR_ASSERT(words_legal, start_i |-> (words_i != '0) && (32'(words_i) <= LOOPS_MAX / 2))

endmodule
