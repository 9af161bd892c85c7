// Two strongest local maxima of the angle spectrum and their interpolated angles.
`include "sgr_assert.svh"

module sgr_angle_peak
  import sgr_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  frame_ctx_t [1:0]              ctx_i,
  // POWER OF COLUMNS 2j AND 2j + 1
  input  logic                          pw_valid_i,
  input  logic       [3:0]              pw_row_i,
  input  logic       [1:0][POWER_W-1:0] pw_power_i,
  input  logic                          pw_pair_last_i,
  input  logic                          pw_det_last_i,
  input  logic                          pw_slot_i,
  input  logic                          pw_ovf_i,
  // RESULT OF A DETECTION
  output logic                          res_valid_o,
  output logic                          res_second_o,
  output logic                          res_ovf_o,
  output logic       [1:0][ANGLE_W-1:0] res_azimuth_o,
  output logic       [1:0][ANGLE_W-1:0] res_elevation_o
);

  localparam int unsigned ROWS = 16;
  localparam int unsigned DIVIDERS = 4;  // two peaks, two axes
  localparam int unsigned QUOTIENT_W = 8;
  localparam int unsigned REM_W = POWER_W + 2;

  typedef logic [ROWS-1:0][POWER_W-1:0] column_t;
  typedef column_t [1:0] pair_t;

  typedef struct packed {
    logic valid;
    logic [POWER_W-1:0] power;
    logic [3:0] row;
    logic [5:0] column;
    logic [POWER_W-1:0] left;
    logic [POWER_W-1:0] right;
    logic [POWER_W-1:0] up;
    logic [POWER_W-1:0] down;
  } cand_t;

  // Larger power first, then the lower scan index.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic better(cand_t a, cand_t b);
    if (!a.valid) return 1'b0;
    if (!b.valid) return 1'b1;
    if (a.power != b.power) return a.power > b.power;
    return {a.row, a.column} < {b.row, b.column};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic column_t rotate(column_t value);
    return {value[0], value[ROWS-1:1]};
  endfunction

  function automatic pair_t rotate_pair(pair_t value);
    pair_t rotated;
    for (int unsigned c = 0; c < 2; c++) begin
      rotated[c] = rotate(value[c]);
    end
    return rotated;
  endfunction

  // COLUMN PAIR REGISTERS
  // The pair being filled, the last two complete pairs and the first pair of
  // the detection, which the wrap round needs after the last pair.
  pair_t fill_q;
  pair_t cur_q;
  pair_t prev_q;
  pair_t first_q;
  pair_t merged;
  logic fill_started_q;
  logic [4:0] pair_q;  // pair being filled
  logic wrap_pending_q;
  logic pend_slot_q;
  logic pend_ovf_q;
  logic complete;
  logic flush;
  logic shift;

  // ROUND CONTROL
  logic round_active_q;
  logic round_wrap_q;
  logic [3:0] round_row_q;
  logic [4:0] round_pair_q;
  logic round_start;
  logic round_wrap_start;
  logic round_end;

  assign complete = pw_valid_i && pw_pair_last_i;
  assign flush = wrap_pending_q && !round_active_q && !fill_started_q && !pw_valid_i;
  assign shift = complete || flush;
  assign round_wrap_start = (complete && wrap_pending_q) || flush;
  assign round_start = round_wrap_start || (complete && pair_q != '0);
  assign round_end = round_active_q && (round_row_q == 4'(ROWS - 1));

  always_comb begin
    merged = fill_q;
    for (int unsigned c = 0; c < 2; c++) begin
      merged[c][pw_row_i] = pw_power_i[c];
    end
  end

  // Every column rotates by one row per round cycle and is back in place
  // when the round ends.
  pair_t prev_rot;
  pair_t cur_rot;
  pair_t first_rot;

  assign prev_rot  = round_active_q ? rotate_pair(prev_q) : prev_q;
  assign cur_rot   = round_active_q ? rotate_pair(cur_q) : cur_q;
  assign first_rot = round_active_q ? rotate_pair(first_q) : first_q;

  always_ff @(posedge clk_i) begin
    if (pw_valid_i) begin
      fill_q <= merged;
    end
    prev_q  <= shift ? cur_rot : prev_rot;
    cur_q   <= complete ? merged : cur_rot;
    first_q <= (complete && pair_q == 5'd1) ? cur_rot : first_rot;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_started_q <= 1'b0;
      pair_q <= '0;
      wrap_pending_q <= 1'b0;
      pend_slot_q <= 1'b0;
      pend_ovf_q <= 1'b0;
      round_active_q <= 1'b0;
      round_wrap_q <= 1'b0;
      round_row_q <= '0;
      round_pair_q <= '0;
    end else begin
      if (pw_valid_i) begin
        fill_started_q <= !pw_pair_last_i;
      end
      if (complete) begin
        pair_q <= pair_q + 5'd1;
      end
      if (round_wrap_start) begin
        wrap_pending_q <= 1'b0;
      end
      if (complete && pw_det_last_i) begin
        wrap_pending_q <= 1'b1;
        pend_slot_q <= pw_slot_i;
        pend_ovf_q <= pw_ovf_i;
      end
      if (round_start) begin
        round_active_q <= 1'b1;
        round_wrap_q <= round_wrap_start;
        round_row_q <= '0;
        round_pair_q <= pair_q;
      end else if (round_end) begin
        round_active_q <= 1'b0;
      end else if (round_active_q) begin
        round_row_q <= round_row_q + 4'd1;
      end
    end
  end

  // LOCAL MAXIMUM TEST
  // Position 0 of every rotated column holds the round's row, 15 the row
  // above and 1 the row below, with wrap. A neighbour earlier in scan order
  // must be strictly smaller, a later one not larger.
  typedef struct packed {
    logic [7:0] pass;
    cand_t cand;
  } test_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic test_t local_test(column_t center, column_t left, column_t right,
                                       logic [3:0] row, logic [5:0] column);
    test_t result;
    logic [POWER_W-1:0] value;
    logic [7:0][POWER_W-1:0] neighbour;
    logic [7:0] earlier;
    value = center[0];
    neighbour = {left[15], center[15], right[15], left[0], right[0], left[1], center[1], right[1]};
    earlier = {{3{row != '0}}, column != '0, column == '1, {3{row == 4'(ROWS - 1)}}};
    for (int unsigned n = 0; n < 8; n++) begin
      result.pass[n] = earlier[n] ? (value > neighbour[n]) : (value >= neighbour[n]);
    end
    result.cand = '{
        valid: 1'b1,
        power: value,
        row: row,
        column: column,
        left: left[0],
        right: right[0],
        up: center[15],
        down: center[1]
    };
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  pair_t right_pair;
  logic [5:0] column_x;
  logic [5:0] column_y;
  test_t [1:0] test_q;
  logic test_valid_q;
  logic test_final_q;

  assign right_pair = round_wrap_q ? first_q : cur_q;
  assign column_x   = round_wrap_q ? 6'd63 : {round_pair_q, 1'b0} - 6'd1;
  assign column_y   = round_wrap_q ? 6'd0 : {round_pair_q, 1'b0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_valid_q <= 1'b0;
      test_final_q <= 1'b0;
    end else begin
      test_valid_q <= round_active_q;
      test_final_q <= round_end && round_wrap_q;
    end
  end

  always_ff @(posedge clk_i) begin
    test_q[0] <= local_test(prev_q[1], prev_q[0], right_pair[0], round_row_q, column_x);
    test_q[1] <= local_test(right_pair[0], prev_q[1], right_pair[1], round_row_q, column_y);
  end

  // PAIR ORDER
  cand_t [1:0] found;
  cand_t high_q;
  cand_t low_q;
  logic sort_final_q;

  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      found[k] = test_q[k].cand;
      found[k].valid = test_valid_q && (&test_q[k].pass);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_q <= '0;
      low_q <= '0;
      sort_final_q <= 1'b0;
    end else begin
      sort_final_q <= test_final_q;
      if (better(found[1], found[0])) begin
        high_q <= found[1];
        low_q  <= found[0];
      end else begin
        high_q <= found[0];
        low_q  <= found[1];
      end
    end
  end

  // TWO BEST OF THE DETECTION
  cand_t best_q;
  cand_t second_q;
  cand_t best_d;
  cand_t second_d;
  logic done_q;
  logic done_slot_q;
  logic done_ovf_q;
  cand_t [1:0] done_cand_q;

  always_comb begin
    if (better(high_q, best_q)) begin
      best_d   = high_q;
      second_d = better(low_q, best_q) ? low_q : best_q;
    end else begin
      best_d   = best_q;
      second_d = better(high_q, second_q) ? high_q : second_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_q   <= '0;
      second_q <= '0;
      done_q   <= 1'b0;
    end else begin
      done_q <= sort_final_q;
      if (sort_final_q) begin
        best_q   <= '0;
        second_q <= '0;
      end else begin
        best_q   <= best_d;
        second_q <= second_d;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sort_final_q) begin
      done_cand_q <= {second_d, best_d};
      done_slot_q <= pend_slot_q;
      done_ovf_q  <= pend_ovf_q;
    end
  end

  // INTERPOLATION
  typedef enum logic [2:0] {
    INTERP_IDLE,
    INTERP_RATIO,
    INTERP_SPAN,
    INTERP_DIVIDE,
    INTERP_ANGLE
  } interp_state_e;

  interp_state_e interp_q;
  logic [2:0] step_q;
  cand_t [1:0] peak_q;
  logic ovf_q;
  logic [POWER_W-1:0] limit_q;
  logic second_q_ok;
  logic [DIVIDERS-1:0][POWER_W:0] sum_q;  // A + C
  logic [DIVIDERS-1:0][POWER_W:0] diff_q;  // C - A, two's complement
  logic [DIVIDERS-1:0][REM_W-1:0] span_q;  // D = 2B - A - C
  logic [DIVIDERS-1:0][REM_W-1:0] rem_q;
  logic [DIVIDERS-1:0] negative_q;
  logic [DIVIDERS-1:0][QUOTIENT_W-1:0] quotient_q;
  logic [DIVIDERS-1:0][POWER_W-1:0] value_a;
  logic [DIVIDERS-1:0][POWER_W-1:0] value_b;
  logic [DIVIDERS-1:0][POWER_W-1:0] value_c;

  logic [DIVIDERS-1:0][POWER_W:0] magnitude;
  logic [DIVIDERS-1:0][REM_W-1:0] trial;

  always_comb begin
    for (int unsigned k = 0; k < DIVIDERS; k++) begin
      magnitude[k] = diff_q[k][POWER_W] ? (~diff_q[k] + 1'b1) : diff_q[k];
      trial[k] = (step_q == '0) ? rem_q[k] : rem_q[k] << 1;
      value_b[k] = peak_q[k/2].power;
      value_a[k] = (k % 2 == 0) ? peak_q[k/2].left : peak_q[k/2].up;
      value_c[k] = (k % 2 == 0) ? peak_q[k/2].right : peak_q[k/2].down;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interp_q <= INTERP_IDLE;
      step_q   <= '0;
    end else begin
      case (interp_q)
        INTERP_IDLE: begin
          if (done_q) begin
            interp_q <= INTERP_RATIO;
          end
        end
        INTERP_RATIO: interp_q <= INTERP_SPAN;
        INTERP_SPAN: begin
          interp_q <= INTERP_DIVIDE;
          step_q   <= '0;
        end
        INTERP_DIVIDE: begin
          step_q <= step_q + 3'd1;
          if (step_q == 3'(QUOTIENT_W - 1)) begin
            interp_q <= INTERP_ANGLE;
          end
        end
        default: interp_q <= INTERP_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (interp_q == INTERP_IDLE && done_q) begin
      peak_q  <= done_cand_q;
      ovf_q   <= done_ovf_q;
      limit_q <= done_cand_q[0].power >> ctx_i[done_slot_q].prof.peak_ratio_shift;
    end
    if (interp_q == INTERP_RATIO) begin
      second_q_ok <= peak_q[1].valid && (peak_q[1].power > limit_q);
      for (int unsigned k = 0; k < DIVIDERS; k++) begin
        sum_q[k]  <= (POWER_W + 1)'(value_a[k]) + (POWER_W + 1)'(value_c[k]);
        diff_q[k] <= (POWER_W + 1)'(value_c[k]) - (POWER_W + 1)'(value_a[k]);
      end
    end
    if (interp_q == INTERP_SPAN) begin
      for (int unsigned k = 0; k < DIVIDERS; k++) begin
        span_q[k] <= (REM_W'(value_b[k]) << 1) - REM_W'(sum_q[k]);
        negative_q[k] <= diff_q[k][POWER_W];
        rem_q[k] <= REM_W'(magnitude[k]);
        quotient_q[k] <= '0;
      end
    end
    // Restoring division of 128 |C - A| by D, one quotient bit per cycle.
    // |C - A| never exceeds D at a local maximum, so the quotient fits 8 bits.
    if (interp_q == INTERP_DIVIDE) begin
      for (int unsigned k = 0; k < DIVIDERS; k++) begin
        if (trial[k] >= span_q[k]) begin
          rem_q[k] <= trial[k] - span_q[k];
          quotient_q[k] <= {quotient_q[k][QUOTIENT_W-2:0], 1'b1};
        end else begin
          rem_q[k] <= trial[k];
          quotient_q[k] <= {quotient_q[k][QUOTIENT_W-2:0], 1'b0};
        end
      end
    end
  end

  // ANGLES
  function automatic logic [ANGLE_W-1:0] angle(logic [7:0] bin, logic [REM_W-1:0] span,
                                               logic negative, logic [QUOTIENT_W-1:0] quotient);
    logic signed [ANGLE_W-1:0] offset;
    offset = (span == '0) ? '0 : negative ? -ANGLE_W'(quotient) : ANGLE_W'(quotient);
    return {bin, 8'd0} + offset;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_o <= 1'b0;
    end else begin
      res_valid_o <= (interp_q == INTERP_ANGLE);
    end
  end

  always_ff @(posedge clk_i) begin
    if (interp_q == INTERP_ANGLE) begin
      res_second_o <= second_q_ok;
      res_ovf_o <= ovf_q;
      for (int unsigned p = 0; p < 2; p++) begin
        res_azimuth_o[p] <= angle(
            {
              {2{peak_q[p].column[5]}}, peak_q[p].column
            },
            span_q[2*p],
            negative_q[2*p],
            quotient_q[2*p]
        );
        res_elevation_o[p] <= angle(
            {
              {4{peak_q[p].row[3]}}, peak_q[p].row
            },
            span_q[2*p+1],
            negative_q[2*p+1],
            quotient_q[2*p+1]
        );
      end
    end
  end

  // CHECKS
  `SGR_COVER(wrap_by_flush, flush)
  `SGR_COVER(wrap_on_next_detection, complete && wrap_pending_q)
  `SGR_COVER(second_peak_tie,
             done_q && done_cand_q[1].valid && done_cand_q[1].power == done_cand_q[0].power)
  `SGR_ASSERT(shift_at_round_end, shift |-> !round_active_q || round_end)
  `SGR_ASSERT(wrap_after_first_pair, complete && wrap_pending_q |-> pair_q == '0)
  `SGR_ASSERT(detection_ends_on_last_pair,
              complete && pw_det_last_i |-> pair_q == '1 && !wrap_pending_q)
  `SGR_ASSERT(result_taken, done_q |-> interp_q == INTERP_IDLE)
  `SGR_ASSERT(best_found, done_q |-> done_cand_q[0].valid)
  `SGR_ASSERT(
      span_covers_difference,
      interp_q == INTERP_DIVIDE && step_q == '0 |-> rem_q[0] <= span_q[0] && rem_q[1] <= span_q[1])

endmodule
