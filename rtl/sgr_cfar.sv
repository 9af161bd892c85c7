// Two-dimensional CFAR over streamed power rows.
module sgr_cfar
  import sgr_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,
  input  frame_ctx_t [1:0]  ctx_i,
  // POWER CELLS
  input  logic              pow_valid_i,
  output logic              pow_ready_o,
  input  power_beat_t       pow_i,
  // DETECTIONS AND FRAME TOKENS
  output logic              det_valid_o,
  input  logic              det_ready_i,
  output det_beat_t         det_o
);

  `include "sgr_assert.svh"

  localparam int unsigned GUARD_MAX = 4;
  localparam int unsigned TRAIN_MAX = 16;
  localparam int unsigned ROWS = 2 * (GUARD_MAX + TRAIN_MAX) + 1;  // row window
  localparam int unsigned SLOT_W = $clog2(ROWS);
  localparam int unsigned ROW_ADDR_W = SLOT_W + LOOP_W;
  localparam int unsigned TRAIN_SUM_W = POWER_W + $clog2(TRAIN_MAX) + 1;  // 2 * TRAIN_MAX cells
  localparam int unsigned PROD_W = TRAIN_SUM_W + 16;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned ROWS_W = RANGE_W + 1;

  typedef enum logic [2:0] {
    DECIDE_IDLE,
    DECIDE_START,
    DECIDE_INIT,
    DECIDE_CELL,
    DECIDE_NEXT_ROW,
    DECIDE_END
  } decide_state_e;

  // Reads of the row memory, tagged with what the returned word is for
  typedef enum logic [2:0] {
    OP_NONE,
    OP_INIT_LEFT,
    OP_INIT_RIGHT,
    OP_CELL,
    OP_LEFT_ADD,
    OP_LEFT_SUB,
    OP_RIGHT_ADD,
    OP_RIGHT_SUB
  } read_op_e;

  // FRAME UNDER DECISION
  logic               frame_active_q;
  logic               frame_slot_q;
  logic [FRAME_W-1:0] frame_num_q;
  // Only the size and CFAR fields of the profile are used here
  /* verilator lint_off UNUSEDSIGNAL */
  profile_t           prof;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ROWS_W-1:0]  range_size;
  logic [LOOP_W:0]    loops;
  logic [LOOP_W-1:0]  loop_mask;
  logic [5:0]         decide_lag;  // rows past a row before it is decided

  assign prof       = ctx_i[frame_slot_q].prof;
  assign range_size = ROWS_W'(1) << prof.n_log2;
  assign loops      = (LOOP_W + 1)'(1) << prof.l_log2;
  assign loop_mask  = LOOP_W'(loops - 1'b1);
  assign decide_lag = 6'(prof.cfar_gr) + 6'(prof.cfar_tr);

  // INPUT SIDE
  logic               in_first_cell;
  logic               in_fire;
  logic [ROWS_W-1:0]  rows_in_q;  // complete rows stored this frame
  logic [SLOT_W-1:0]  wr_slot_q;
  logic [ROWS_W-1:0]  decide_row_q;
  logic [SLOT_W-1:0]  rd_slot_q;
  logic               row_room;
  logic               last_row_in_q;

  assign in_first_cell = (pow_i.range == '0) && (pow_i.doppler == '0);
  assign row_room      = (rows_in_q - decide_row_q) < ROWS_W'(ROWS);
  assign pow_ready_o   = in_first_cell ? !frame_active_q : (frame_active_q && row_room);
  assign in_fire       = pow_valid_i && pow_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_in_q     <= '0;
      wr_slot_q     <= '0;
      last_row_in_q <= 1'b0;
    end else if (in_fire) begin
      if (in_first_cell) begin
        rows_in_q     <= '0;
        wr_slot_q     <= '0;
        last_row_in_q <= 1'b0;
      end
      if (pow_i.last_bin) begin
        rows_in_q     <= (in_first_cell ? ROWS_W'(0) : rows_in_q) + 1'b1;
        wr_slot_q     <= (wr_slot_q == SLOT_W'(ROWS - 1)) ? '0 : wr_slot_q + 1'b1;
        last_row_in_q <= pow_i.last_row;
      end
    end
  end

  // ROW MEMORY
  logic                  rd_en;
  logic [LOOP_W-1:0]     rd_index;
  logic [POWER_W-1:0]    rd_data;
  logic [ROW_ADDR_W-1:0] wr_addr;

  assign wr_addr = {(in_first_cell ? SLOT_W'(0) : wr_slot_q), pow_i.doppler};

  sgr_ram_1r1w #(
    .WIDTH(POWER_W),
    .DEPTH(ROWS * LOOPS_MAX)
  ) u_rows (
    .clk_i    (clk_i),
    .rd_en_i  (rd_en),
    .rd_addr_i({rd_slot_q, rd_index}),
    .rd_data_o(rd_data),
    .wr_en_i  (in_fire),
    .wr_addr_i(wr_addr),
    .wr_data_i(pow_i.power)
  );

  // DECISION SEQUENCER
  decide_state_e     state_q, state_d;
  logic [LOOP_W-1:0] cell_q, cell_d;
  logic [5:0]        step_q, step_d;  // read within the init run or the cell
  logic              row_ready;
  logic              token_push;
  token_e            token_kind;
  logic              out_room;
  logic [2:0]        cells_in_flight_q;
  logic              cell_issue;
  logic              cell_retire;
  read_op_e          op_issue;
  read_op_e          op_return_q;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic [LOOP_W-1:0] train_span;

  assign row_ready = ((rows_in_q > decide_row_q + ROWS_W'(decide_lag)) || last_row_in_q)
                  && (decide_row_q < rows_in_q);
  assign out_room  = (32'(out_count) + 32'(cells_in_flight_q)) < (OUT_DEPTH - 1);
  assign train_span = LOOP_W'(prof.cfar_gd) + LOOP_W'(prof.cfar_td);

  always_comb begin
    state_d    = state_q;
    cell_d     = cell_q;
    step_d     = step_q;
    rd_en      = 1'b0;
    rd_index   = '0;
    op_issue   = OP_NONE;
    token_push = 1'b0;
    token_kind = TOKEN_START;
    cell_issue = 1'b0;

    unique case (state_q)
      DECIDE_IDLE: begin
        if (frame_active_q && row_ready) begin
          state_d = (decide_row_q == '0) ? DECIDE_START : DECIDE_INIT;
          step_d  = '0;
          cell_d  = '0;
        end
      end

      DECIDE_START: begin
        if (out_room && (cells_in_flight_q == '0)) begin
          token_push = 1'b1;
          token_kind = TOKEN_START;
          state_d    = DECIDE_INIT;
        end
      end

      // Training sums of cell 0, left side then right side
      DECIDE_INIT: begin
        if (!prof.cfar_doppler_en) begin
          state_d = DECIDE_CELL;
          step_d  = '0;
        end else begin
          rd_en = 1'b1;
          if (step_q < 6'(prof.cfar_td)) begin
            rd_index = (LOOP_W'(0) - LOOP_W'(prof.cfar_gd) - LOOP_W'(step_q) - 1'b1) & loop_mask;
            op_issue = OP_INIT_LEFT;
          end else begin
            rd_index = (LOOP_W'(prof.cfar_gd) + LOOP_W'(step_q) - LOOP_W'(prof.cfar_td) + 1'b1) & loop_mask;
            op_issue = OP_INIT_RIGHT;
          end
          if (step_q == 6'(2 * prof.cfar_td - 1)) begin
            state_d = DECIDE_CELL;
            step_d  = '0;
          end else begin
            step_d = step_q + 1'b1;
          end
        end
      end

      // Cell power, then the four window updates for the next cell
      DECIDE_CELL: begin
        unique case (step_q[2:0])
          3'd0: begin
            if (out_room) begin
              rd_en      = 1'b1;
              rd_index   = cell_q;
              op_issue   = OP_CELL;
              cell_issue = 1'b1;
              step_d     = prof.cfar_doppler_en ? 6'd1 : 6'd0;
              if (!prof.cfar_doppler_en) begin
                if (cell_q == loop_mask) begin
                  state_d = DECIDE_NEXT_ROW;
                end else begin
                  cell_d = cell_q + 1'b1;
                end
              end
            end
          end
          3'd1: begin
            rd_en    = 1'b1;
            rd_index = (cell_q - LOOP_W'(prof.cfar_gd)) & loop_mask;
            op_issue = OP_LEFT_ADD;
            step_d   = 6'd2;
          end
          3'd2: begin
            rd_en    = 1'b1;
            rd_index = (cell_q - LOOP_W'(train_span)) & loop_mask;
            op_issue = OP_LEFT_SUB;
            step_d   = 6'd3;
          end
          3'd3: begin
            rd_en    = 1'b1;
            rd_index = (cell_q + LOOP_W'(train_span) + 1'b1) & loop_mask;
            op_issue = OP_RIGHT_ADD;
            step_d   = 6'd4;
          end
          default: begin
            rd_en    = 1'b1;
            rd_index = (cell_q + LOOP_W'(prof.cfar_gd) + 1'b1) & loop_mask;
            op_issue = OP_RIGHT_SUB;
            step_d   = 6'd0;
            if (cell_q == loop_mask) begin
              state_d = DECIDE_NEXT_ROW;
            end else begin
              cell_d = cell_q + 1'b1;
            end
          end
        endcase
      end

      DECIDE_NEXT_ROW: begin
        state_d = (decide_row_q + 1'b1 == range_size) ? DECIDE_END : DECIDE_IDLE;
      end

      DECIDE_END: begin
        if (out_room && (cells_in_flight_q == '0)) begin
          token_push = 1'b1;
          token_kind = TOKEN_END;
          state_d    = DECIDE_IDLE;
        end
      end

      default: begin
        state_d = DECIDE_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= DECIDE_IDLE;
      cell_q         <= '0;
      step_q         <= '0;
      decide_row_q   <= '0;
      rd_slot_q      <= '0;
      op_return_q    <= OP_NONE;
      frame_active_q <= 1'b0;
      frame_slot_q   <= 1'b0;
      frame_num_q    <= '0;
    end else begin
      state_q     <= state_d;
      cell_q      <= cell_d;
      step_q      <= step_d;
      op_return_q <= op_issue;

      if (state_q == DECIDE_NEXT_ROW) begin
        decide_row_q <= decide_row_q + 1'b1;
        rd_slot_q    <= (rd_slot_q == SLOT_W'(ROWS - 1)) ? '0 : rd_slot_q + 1'b1;
      end

      if (in_fire && in_first_cell) begin
        frame_active_q <= 1'b1;
        frame_slot_q   <= pow_i.slot;
        frame_num_q    <= pow_i.frame;
        decide_row_q   <= '0;
        rd_slot_q      <= '0;
      end else if (token_push && (token_kind == TOKEN_END)) begin
        frame_active_q <= 1'b0;
      end
    end
  end

  // TRAINING SUMS
  logic [TRAIN_SUM_W-1:0] left_sum_q;
  logic [TRAIN_SUM_W-1:0] right_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_sum_q  <= '0;
      right_sum_q <= '0;
    end else begin
      if ((state_q == DECIDE_IDLE) || (state_q == DECIDE_START)) begin
        left_sum_q  <= '0;
        right_sum_q <= '0;
      end else begin
        unique case (op_return_q)
          OP_INIT_LEFT, OP_LEFT_ADD:   left_sum_q  <= left_sum_q + TRAIN_SUM_W'(rd_data);
          OP_LEFT_SUB:                 left_sum_q  <= left_sum_q - TRAIN_SUM_W'(rd_data);
          OP_INIT_RIGHT, OP_RIGHT_ADD: right_sum_q <= right_sum_q + TRAIN_SUM_W'(rd_data);
          OP_RIGHT_SUB:                right_sum_q <= right_sum_q - TRAIN_SUM_W'(rd_data);
          default: begin
          end
        endcase
      end
    end
  end

  // THRESHOLD PIPELINE
  // The 16 x 37 bit scale multiply is split into three partial products over two stages.
  logic                 test_valid_q;
  logic                 pass_all_q;
  logic [POWER_W-1:0]   cell_power_q;
  logic [TRAIN_SUM_W-1:0]     train_sum_q;
  logic [LOOP_W-1:0]    cell_index_q;
  logic [RANGE_W-1:0]   cell_range_q;
  logic [LOOP_W-1:0]    return_cell_q;

  logic                 prod_valid_q;
  logic                 prod_pass_all_q;
  logic [28:0]          part_low_q;
  logic [28:0]          part_mid_q;
  logic [26:0]          part_high_q;
  logic [POWER_W-1:0]   prod_power_q;
  logic [LOOP_W-1:0]    prod_cell_q;
  logic [RANGE_W-1:0]   prod_range_q;

  logic                 thr_valid_q;
  logic                 thr_pass_all_q;
  logic [PROD_W-9:0]    threshold_q;
  logic [POWER_W-1:0]   thr_power_q;
  logic [LOOP_W-1:0]    thr_cell_q;
  logic [RANGE_W-1:0]   thr_range_q;

  // The low bits of the product are below the threshold's binary point
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PROD_W-1:0]    product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 detect;
  logic [POWER_W-1:0]   noise;
  logic                 det_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_cell_q <= '0;
    end else if (cell_issue) begin
      return_cell_q <= cell_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_valid_q    <= 1'b0;
      pass_all_q      <= 1'b0;
      cell_power_q    <= '0;
      train_sum_q     <= '0;
      cell_index_q    <= '0;
      cell_range_q    <= '0;
      prod_valid_q    <= 1'b0;
      prod_pass_all_q <= 1'b0;
      part_low_q      <= '0;
      part_mid_q      <= '0;
      part_high_q     <= '0;
      prod_power_q    <= '0;
      prod_cell_q     <= '0;
      prod_range_q    <= '0;
      thr_valid_q     <= 1'b0;
      thr_pass_all_q  <= 1'b0;
      threshold_q     <= '0;
      thr_power_q     <= '0;
      thr_cell_q      <= '0;
      thr_range_q     <= '0;
    end else begin
      test_valid_q <= (op_return_q == OP_CELL);
      if (op_return_q == OP_CELL) begin
        pass_all_q   <= !prof.cfar_doppler_en;
        cell_power_q <= rd_data;
        train_sum_q  <= left_sum_q + right_sum_q;
        cell_index_q <= return_cell_q;
        cell_range_q <= RANGE_W'(decide_row_q);
      end

      prod_valid_q <= test_valid_q;
      if (test_valid_q) begin
        prod_pass_all_q <= pass_all_q;
        part_low_q      <= prof.cfar_alpha_d * train_sum_q[12:0];
        part_mid_q      <= prof.cfar_alpha_d * train_sum_q[25:13];
        part_high_q     <= prof.cfar_alpha_d * train_sum_q[TRAIN_SUM_W-1:26];
        prod_power_q    <= cell_power_q;
        prod_cell_q     <= cell_index_q;
        prod_range_q    <= cell_range_q;
      end

      thr_valid_q <= prod_valid_q;
      if (prod_valid_q) begin
        thr_pass_all_q <= prod_pass_all_q;
        threshold_q    <= product[PROD_W-1:8];
        thr_power_q    <= prod_power_q;
        thr_cell_q     <= prod_cell_q;
        thr_range_q    <= prod_range_q;
      end
    end
  end

  assign product = PROD_W'(part_low_q) + (PROD_W'(part_mid_q) << 13) + (PROD_W'(part_high_q) << 26);

  assign detect   = thr_pass_all_q || (PROD_W'(thr_power_q) > PROD_W'(threshold_q));
  assign noise    = thr_pass_all_q ? '0
                  : ((threshold_q >> POWER_W) != '0) ? {POWER_W{1'b1}} : threshold_q[POWER_W-1:0];
  assign det_push = thr_valid_q && detect;

  assign cell_retire = thr_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cells_in_flight_q <= '0;
    end else begin
      cells_in_flight_q <= cells_in_flight_q + 3'(cell_issue) - 3'(cell_retire);
    end
  end

  // OUTPUT FIFO
  det_beat_t out_beat;
  logic      out_push;
  logic      out_in_ready;

  always_comb begin
    out_beat             = '0;
    out_beat.frame       = frame_num_q;
    out_beat.slot        = frame_slot_q;
    if (det_push) begin
      out_beat.kind        = TOKEN_ENTRY;
      out_beat.det.range   = thr_range_q;
      out_beat.det.doppler = thr_cell_q;
      out_beat.det.power   = thr_power_q;
      out_beat.det.noise   = noise;
    end else begin
      out_beat.kind = token_kind;
    end
  end

  assign out_push = det_push || token_push;

  sgr_fifo #(
    .WIDTH($bits(det_beat_t)),
    .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (out_push),
    .in_ready_o (out_in_ready),
    .in_data_i  (out_beat),
    .out_valid_o(det_valid_o),
    .out_ready_i(det_ready_i),
    .out_data_o (det_o),
    .count_o    (out_count)
  );

  // ASSERTIONS
  `SGR_ASSERT(push_has_room, out_push |-> out_in_ready)
  `SGR_ASSERT(one_push_source, !(det_push && token_push))
  `SGR_ASSERT(cells_in_flight_bounded, cells_in_flight_q <= 3'(OUT_DEPTH))
  `SGR_ASSERT(row_window_not_overrun, in_fire |-> (rows_in_q - decide_row_q) < ROWS_W'(ROWS))
  `SGR_ASSERT(input_stable, (pow_valid_i && !pow_ready_o) |=> (pow_valid_i && $stable(pow_i)))
  `SGR_ASSERT(output_stable, (det_valid_o && !det_ready_i) |=> (det_valid_o && $stable(det_o)))

endmodule
