// CFAR Doppler training sums and local-peak window of the row under decision.
module sgr_cfar_local
  import sgr_pkg::*;
#(
  parameter  int unsigned SLOTS  = 42,
  localparam int unsigned SLOT_W = $clog2(SLOTS),
  localparam int unsigned WORD_W = $clog2(LOOPS_MAX / 2),
  localparam int unsigned TSUM_W = POWER_W + 4             // 16 training cells
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  // ROW START
  input  logic                            start_i,
  input  logic [ SLOT_W-1:0]              slot_prev_i,
  input  logic [ SLOT_W-1:0]              slot_centre_i,
  input  logic [ SLOT_W-1:0]              slot_next_i,
  input  logic [RANGE_W-1:0]              row_i,
  input  logic [FRAME_W-1:0]              frame_i,
  input  logic                            ctx_slot_i,
  input  logic                            prev_valid_i,    // row r - 1 is in the frame
  input  logic                            next_valid_i,    // row r + 1 is in the frame
  input  logic                            first_row_i,
  input  logic                            last_row_i,
  input  logic [ LOOP_W-1:0]              loop_mask_i,     // cells in the row - 1
  input  logic [        2:0]              guard_i,
  input  logic [        4:0]              train_i,
  output logic                            idle_o,          // every read of the row issued
  output logic                            finish_o,        // the last read of the row issues now
  // ROW READS
  output logic                            rd_en_o,
  output logic [ SLOT_W-1:0]              rd_slot_o,
  output logic [ WORD_W-1:0]              rd_word_o,
  input  logic                            rd_grant_i,
  input  logic [        1:0][POWER_W-1:0] rd_data_i,       // three cycles after the grant
  // CELLS
  output logic                            cell_valid_o,
  input  logic                            cell_ready_i,
  output logic [FRAME_W-1:0]              cell_frame_o,
  output logic                            cell_slot_o,
  output logic [RANGE_W-1:0]              cell_range_o,
  output logic [ LOOP_W-1:0]              cell_doppler_o,
  output logic [POWER_W-1:0]              cell_power_o,
  output logic [ TSUM_W-1:0]              cell_left_o,     // SL
  output logic [ TSUM_W-1:0]              cell_right_o,    // SR
  output logic                            cell_peak_o,
  output logic                            cell_first_o,    // first cell of the frame
  output logic                            cell_last_o      // last cell of the frame
);

  `include "sgr_assert.svh"

  localparam int unsigned CELL_DEPTH = 4;
  localparam int unsigned CELL_COUNT_W = $clog2(CELL_DEPTH + 1);
  localparam int unsigned WORD_OPS = 11;  // three window reads, four sum updates per cell

  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_PREFILL,
    ISSUE_INIT,
    ISSUE_WORD
  } issue_state_e;

  typedef enum logic [2:0] {
    OP_PREV,
    OP_CENTRE,
    OP_NEXT,
    OP_LEFT_SUB,
    OP_LEFT_ADD,
    OP_RIGHT_SUB,
    OP_RIGHT_ADD
  } op_e;

  typedef struct packed {
    logic              valid;
    op_e               op;
    logic              clear;   // first read of a row
    logic              emit;    // decide the cell before this read is applied
    logic [LOOP_W-1:0] bin;     // cell read
    logic [LOOP_W-1:0] centre;  // cell decided
  } tag_t;

  typedef struct packed {
    logic [SLOT_W-1:0]  slot_prev;
    logic [SLOT_W-1:0]  slot_centre;
    logic [SLOT_W-1:0]  slot_next;
    logic [RANGE_W-1:0] row;
    logic [FRAME_W-1:0] frame;
    logic               ctx_slot;
    logic               prev_valid;
    logic               next_valid;
    logic               first_row;
    logic               last_row;
    logic [LOOP_W-1:0]  loop_mask;
    logic [2:0]         guard;
    logic [4:0]         train;
  } row_info_t;

  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic               slot;
    logic [RANGE_W-1:0] range;
    logic [LOOP_W-1:0]  doppler;
    logic [POWER_W-1:0] power;
    logic [TSUM_W-1:0]  left;
    logic [TSUM_W-1:0]  right;
    logic               peak;
    logic               first;
    logic               last;
  } cell_t;

  // ISSUE SIDE
  issue_state_e                    state_q;
  logic         [             5:0] step_q;
  logic         [      WORD_W-1:0] word_q;
  row_info_t                       issue_q;
  logic         [      WORD_W-1:0] word_mask;

  op_e                             op;
  logic                            op_clear;
  logic                            op_emit;
  logic                            op_last;  // last read of the current phase
  logic         [      LOOP_W-1:0] op_cell;
  logic         [             1:0] window_row;
  logic         [      LOOP_W-1:0] cell_base;
  logic         [             1:0] update;
  logic         [      LOOP_W-1:0] guard_cells;
  logic         [      LOOP_W-1:0] train_cells;
  logic                            credit;
  logic                            issue;

  logic         [CELL_COUNT_W-1:0] cell_count;
  logic         [             2:0] emits_in_flight_q;

  assign word_mask   = WORD_W'(issue_q.loop_mask >> 1);
  assign guard_cells = LOOP_W'(issue_q.guard);
  assign train_cells = LOOP_W'(issue_q.train);

  always_comb begin
    op         = OP_PREV;
    op_clear   = 1'b0;
    op_emit    = 1'b0;
    op_last    = 1'b0;
    op_cell    = '0;
    window_row = '0;
    cell_base  = '0;
    update     = '0;

    unique case (state_q)
      // Words L/2 - 1 and 0 of the three rows
      ISSUE_PREFILL: begin
        window_row = (step_q < 6'd3) ? step_q[1:0] : 2'(step_q - 6'd3);
        op         = op_e'(window_row);
        op_cell    = (step_q < 6'd3) ? LOOP_W'({word_mask, 1'b0}) : '0;
        op_clear   = (step_q == 6'd0);
        op_last    = (step_q == 6'd5);
      end

      // Training cells of cell 0
      ISSUE_INIT: begin
        if (step_q < 6'(issue_q.train)) begin
          op      = OP_LEFT_ADD;
          op_cell = (LOOP_W'(0) - guard_cells - LOOP_W'(step_q) - 1'b1) & issue_q.loop_mask;
        end else begin
          op      = OP_RIGHT_ADD;
          op_cell = (guard_cells + LOOP_W'(step_q) - train_cells + 1'b1) & issue_q.loop_mask;
        end
        op_last = (step_q == 6'(2 * issue_q.train - 1));
      end

      // Next word of the window, then the sum updates of the two cells
      ISSUE_WORD: begin
        if (step_q < 6'd3) begin
          window_row = step_q[1:0];
          op         = op_e'(window_row);
          op_cell    = LOOP_W'({(word_q + 1'b1) & word_mask, 1'b0});
        end else begin
          cell_base = LOOP_W'({word_q, 1'b0}) + LOOP_W'(step_q >= 6'd7);
          update    = 2'(step_q - 6'd3);
          op_emit   = (update == 2'd0);
          unique case (update)
            2'd0: begin
              op      = OP_LEFT_SUB;
              op_cell = cell_base - guard_cells - train_cells;
            end
            2'd1: begin
              op      = OP_LEFT_ADD;
              op_cell = cell_base - guard_cells;
            end
            2'd2: begin
              op      = OP_RIGHT_SUB;
              op_cell = cell_base + guard_cells + 1'b1;
            end
            default: begin
              op      = OP_RIGHT_ADD;
              op_cell = cell_base + guard_cells + train_cells + 1'b1;
            end
          endcase
          op_cell = op_cell & issue_q.loop_mask;
        end
        op_last = (step_q == 6'(WORD_OPS - 1));
      end

      default: begin
      end
    endcase
  end

  assign credit    = (32'(emits_in_flight_q) + 32'(cell_count)) < CELL_DEPTH;
  assign rd_en_o   = (state_q != ISSUE_IDLE) && (!op_emit || credit);
  assign rd_word_o = WORD_W'(op_cell >> 1);
  assign issue     = rd_en_o && rd_grant_i;
  assign idle_o    = (state_q == ISSUE_IDLE);
  assign finish_o  = issue && op_last && (state_q == ISSUE_WORD) && (word_q == word_mask);

  always_comb begin
    unique case (op)
      OP_PREV: rd_slot_o = issue_q.slot_prev;
      OP_NEXT: rd_slot_o = issue_q.slot_next;
      default: rd_slot_o = issue_q.slot_centre;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ISSUE_IDLE;
      step_q  <= '0;
      word_q  <= '0;
      issue_q <= '0;
    end else if (start_i) begin
      state_q <= ISSUE_PREFILL;
      step_q <= '0;
      word_q <= '0;
      issue_q <= '{
          slot_prev: slot_prev_i,
          slot_centre: slot_centre_i,
          slot_next: slot_next_i,
          row: row_i,
          frame: frame_i,
          ctx_slot: ctx_slot_i,
          prev_valid: prev_valid_i,
          next_valid: next_valid_i,
          first_row: first_row_i,
          last_row: last_row_i,
          loop_mask: loop_mask_i,
          guard: guard_i,
          train: train_i
      };
    end else if (issue) begin
      step_q <= op_last ? '0 : step_q + 1'b1;
      if (op_last) begin
        unique case (state_q)
          ISSUE_PREFILL: state_q <= (issue_q.train == '0) ? ISSUE_WORD : ISSUE_INIT;
          ISSUE_INIT:    state_q <= ISSUE_WORD;
          default: begin
            if (word_q == word_mask) begin
              state_q <= ISSUE_IDLE;
            end else begin
              word_q <= word_q + 1'b1;
            end
          end
        endcase
      end
    end
  end

  // READ TAGS
  tag_t tag_q1;
  tag_t tag_q2;
  tag_t tag_q3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q1 <= '0;
      tag_q2 <= '0;
      tag_q3 <= '0;
    end else begin
      tag_q1 <= '{
          valid: issue,
          op: op,
          clear: op_clear,
          emit: op_emit,
          bin: op_cell,
          centre: cell_base
      };
      tag_q2 <= tag_q1;
      tag_q3 <= tag_q2;
    end
  end

  // RETURN SIDE
  // The row of the returns is taken over at the first read of a row, which
  // returns long after the previous row's start and before the next one.
  // The slots and window sizes of the row are needed on the issue side only
  /* verilator lint_off UNUSEDSIGNAL */
  row_info_t                                 ret_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [        2:0][1:0][POWER_W-1:0] win_prev_q;  // words w - 1, w, w + 1
  logic      [        2:0][1:0][POWER_W-1:0] win_centre_q;
  logic      [        2:0][1:0][POWER_W-1:0] win_next_q;
  logic      [ TSUM_W-1:0]                   left_sum_q;
  logic      [ TSUM_W-1:0]                   right_sum_q;
  logic      [POWER_W-1:0]                   ret_cell;

  assign ret_cell = rd_data_i[tag_q3.bin[0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_q        <= '0;
      win_prev_q   <= '0;
      win_centre_q <= '0;
      win_next_q   <= '0;
      left_sum_q   <= '0;
      right_sum_q  <= '0;
    end else if (tag_q3.valid) begin
      if (tag_q3.clear) begin
        ret_q       <= issue_q;
        left_sum_q  <= '0;
        right_sum_q <= '0;
      end
      unique case (tag_q3.op)
        OP_PREV:      win_prev_q <= {rd_data_i, win_prev_q[2:1]};
        OP_CENTRE:    win_centre_q <= {rd_data_i, win_centre_q[2:1]};
        OP_NEXT:      win_next_q <= {rd_data_i, win_next_q[2:1]};
        OP_LEFT_SUB:  left_sum_q <= left_sum_q - TSUM_W'(ret_cell);
        OP_LEFT_ADD:  left_sum_q <= left_sum_q + TSUM_W'(ret_cell);
        OP_RIGHT_SUB: right_sum_q <= right_sum_q - TSUM_W'(ret_cell);
        default:      right_sum_q <= right_sum_q + TSUM_W'(ret_cell);
      endcase
    end
  end

  // LOCAL PEAK
  logic [POWER_W-1:0]              power;
  logic [POWER_W-1:0]              left;
  logic [POWER_W-1:0]              right;
  logic [        2:0][POWER_W-1:0] above;  // row r - 1, every one earlier
  logic [        2:0][POWER_W-1:0] below;  // row r + 1, every one later
  logic                            left_earlier;
  logic                            right_earlier;
  logic                            peak;

  always_comb begin
    if (!tag_q3.centre[0]) begin
      power = win_centre_q[1][0];
      left  = win_centre_q[0][1];
      right = win_centre_q[1][1];
      above = {win_prev_q[1][1], win_prev_q[1][0], win_prev_q[0][1]};
      below = {win_next_q[1][1], win_next_q[1][0], win_next_q[0][1]};
    end else begin
      power = win_centre_q[1][1];
      left  = win_centre_q[1][0];
      right = win_centre_q[2][0];
      above = {win_prev_q[2][0], win_prev_q[1][1], win_prev_q[1][0]};
      below = {win_next_q[2][0], win_next_q[1][1], win_next_q[1][0]};
    end

    // After the wrap, d - 1 of cell 0 comes later and d + 1 of cell L - 1 earlier
    left_earlier = (tag_q3.centre != '0);
    right_earlier = (tag_q3.centre == ret_q.loop_mask);

    peak = (left_earlier ? (power > left) : (power >= left))
        && (right_earlier ? (power > right) : (power >= right));
    for (int unsigned index = 0; index < 3; index++) begin
      if (ret_q.prev_valid && !(power > above[index])) begin
        peak = 1'b0;
      end
      if (ret_q.next_valid && !(power >= below[index])) begin
        peak = 1'b0;
      end
    end
  end

  // CELL OUTPUT
  logic  emit;
  logic  cell_push;
  logic  cell_in_ready;
  cell_t cell_q;
  cell_t cell_head;

  assign emit = tag_q3.valid && tag_q3.emit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_push <= 1'b0;
      cell_q    <= '0;
    end else begin
      cell_push <= emit;
      if (emit) begin
        cell_q <= '{
            frame: ret_q.frame,
            slot: ret_q.ctx_slot,
            range: ret_q.row,
            doppler: tag_q3.centre,
            power: power,
            left: left_sum_q,
            right: right_sum_q,
            peak: peak,
            first: ret_q.first_row && (tag_q3.centre == '0),
            last: ret_q.last_row && (tag_q3.centre == ret_q.loop_mask)
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emits_in_flight_q <= '0;
    end else begin
      emits_in_flight_q <= emits_in_flight_q + 3'(issue && op_emit) - 3'(cell_push);
    end
  end

  sgr_fifo #(
    .WIDTH($bits(cell_t)),
    .DEPTH(CELL_DEPTH)
  ) u_cell_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (cell_push),
    .in_ready_o (cell_in_ready),
    .in_data_i  (cell_q),
    .out_valid_o(cell_valid_o),
    .out_ready_i(cell_ready_i),
    .out_data_o (cell_head),
    .count_o    (cell_count)
  );

  assign cell_frame_o   = cell_head.frame;
  assign cell_slot_o    = cell_head.slot;
  assign cell_range_o   = cell_head.range;
  assign cell_doppler_o = cell_head.doppler;
  assign cell_power_o   = cell_head.power;
  assign cell_left_o    = cell_head.left;
  assign cell_right_o   = cell_head.right;
  assign cell_peak_o    = cell_head.peak;
  assign cell_first_o   = cell_head.first;
  assign cell_last_o    = cell_head.last;

  // ASSERTIONS
  `SGR_ASSERT(cell_push_has_room, cell_push |-> cell_in_ready)
  `SGR_ASSERT(start_when_idle, start_i |-> idle_o)
  `SGR_ASSERT(emits_bounded, 32'(emits_in_flight_q) <= CELL_DEPTH)
  `SGR_ASSERT(train_legal, start_i |-> train_i <= 5'd16 && guard_i <= 3'd4)

endmodule
