// Point-cloud writer with frame headers in the DRAM ring.
module sgr_pcloud
  import sgr_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  frame_ctx_t [ 1:0]       ctx_i,
  input  err_flags_t [ 1:0]       slot_err_i,
  input  logic       [ 1:0][31:0] slot_sat_i,
  input  logic       [ 1:0][15:0] slot_runs_i,
  input  logic       [ 1:0]       dop_done_i,
  // RING
  input  addr_t                   ring_base_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic       [31:0]       ring_size_i,     // below 2 GiB, bit 31 unused
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic       [31:0]       ring_rd_ptr_i,
  output logic       [31:0]       ring_wr_ptr_o,
  output logic                    ring_full_o,
  // RECORDS
  input  logic                    rec_valid_i,
  output logic                    rec_ready_o,
  input  rec_beat_t               rec_i,
  // MEMORY PORT WRITE CLIENT
  output logic                    wr_req_valid_o,
  input  logic                    wr_req_ready_i,
  output wr_req_t                 wr_req_o,
  output beat_t                   wr_data_o,
  output strb_t                   wr_strb_o,
  input  logic                    wr_data_pop_i,
  input  logic                    wr_done_i,
  input  logic                    wr_err_i,
  // HEADER WRITTEN
  output logic                    hdr_done_o,
  output logic                    hdr_done_slot_o
);

  `include "sgr_assert.svh"

  localparam int unsigned OFF_W = 31;
  // Flop queue, kept under the RAM threshold of sgr_fifo so a popped beat is always visible
  localparam int unsigned BEAT_DEPTH = 14;
  localparam int unsigned RECORD_BURST = 8;  // beats
  localparam int unsigned REQ_DEPTH = 8;
  localparam int unsigned HALF_W = AXI_DATA_W / 2;

  typedef struct packed {
    logic             wrap;
    logic [OFF_W-1:0] offset;
  } ring_ptr_t;

  typedef struct packed {
    strb_t strb;
    beat_t data;
  } wr_beat_t;

  typedef enum logic [2:0] {
    PC_IDLE,
    PC_RESERVE,
    PC_RECORDS,
    PC_FLUSH,
    PC_HEADER,
    PC_HEADER_SECOND,
    PC_DRAIN
  } pc_state_e;

  pc_state_e state_q, state_d;

  // RING POINTERS
  ring_ptr_t             pos_q;  // next byte to reserve
  ring_ptr_t             published_q;  // RING_WR_PTR
  ring_ptr_t             header_q;  // header slot of the current frame
  ring_ptr_t             rd_ptr;
  logic      [OFF_W-1:0] size;
  logic      [      1:0] hold_q;  // cycles until free_q reflects pos_q
  logic      [     31:0] off_diff_q;
  logic                  wrap_equal_q;
  logic      [     31:0] free_q;
  logic                  room_record;
  logic                  room_header;
  logic                  reserve_record;
  logic                  reserve_header;

  assign rd_ptr = ring_ptr_t'(ring_rd_ptr_i);
  assign size   = ring_size_i[OFF_W-1:0];

  function automatic ring_ptr_t ptr_advance(ring_ptr_t ptr, logic [OFF_W-1:0] bytes,
                                            logic [OFF_W-1:0] ring_size);
    ring_ptr_t           next;
    logic      [OFF_W:0] sum;
    sum = {1'b0, ptr.offset} + {1'b0, bytes};
    if (sum >= {1'b0, ring_size}) begin
      next.offset = OFF_W'(sum - {1'b0, ring_size});
      next.wrap   = !ptr.wrap;
    end else begin
      next.offset = OFF_W'(sum);
      next.wrap   = ptr.wrap;
    end
    return next;
  endfunction

  // Free bytes in two registered steps, so a reservation waits until free_q has caught up.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      off_diff_q   <= '0;
      wrap_equal_q <= 1'b1;
      free_q       <= '0;
      hold_q       <= 2'd2;
    end else begin
      off_diff_q   <= {1'b0, rd_ptr.offset} - {1'b0, pos_q.offset};
      wrap_equal_q <= (rd_ptr.wrap == pos_q.wrap);
      free_q       <= wrap_equal_q ? (32'(size) + off_diff_q) : off_diff_q;
      if (reserve_record || reserve_header) begin
        hold_q <= 2'd2;
      end else if (hold_q != '0) begin
        hold_q <= hold_q - 1'b1;
      end
    end
  end

  assign room_record = (hold_q == '0) && (free_q >= 32'd16);
  assign room_header = (hold_q == '0) && (free_q >= 32'd32);

  // WRITE QUEUES
  logic                                beat_push;
  logic                                beat_valid;
  wr_beat_t                            beat_in;
  logic                                beat_in_ready;
  wr_beat_t                            beat_out;
  logic     [$clog2(BEAT_DEPTH+1)-1:0] beat_count;
  logic                                req_push;
  wr_req_t                             req_in;
  logic                                req_in_ready;
  logic     [ $clog2(REQ_DEPTH+1)-1:0] req_count;
  logic                                queue_room;

  assign queue_room = (32'(beat_count) <= (BEAT_DEPTH - 2)) && (32'(req_count) <= (REQ_DEPTH - 2));

  sgr_fifo #(
    .WIDTH($bits(wr_beat_t)),
    .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (beat_push),
    .in_ready_o (beat_in_ready),
    .in_data_i  (beat_in),
    .out_valid_o(beat_valid),
    .out_ready_i(wr_data_pop_i),
    .out_data_o (beat_out),
    .count_o    (beat_count)
  );

  sgr_fifo #(
    .WIDTH($bits(wr_req_t)),
    .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (req_push),
    .in_ready_o (req_in_ready),
    .in_data_i  (req_in),
    .out_valid_o(wr_req_valid_o),
    .out_ready_i(wr_req_ready_i),
    .out_data_o (wr_req_o),
    .count_o    (req_count)
  );

  assign wr_data_o = beat_out.data;
  assign wr_strb_o = beat_out.strb;

  // CURRENT BEAT AND BURST
  logic                      cur_valid_q;
  logic       [   OFF_W-1:0] cur_offset_q;  // ring offset of the beat
  wr_beat_t                  cur_beat_q;
  logic       [   OFF_W-1:0] burst_offset_q;
  logic       [         4:0] burst_beats_q;  // beats of the burst already queued

  // FRAME
  logic                      frame_slot_q;
  logic       [ FRAME_W-1:0] frame_num_q;
  logic       [        31:0] records_q;
  logic       [        15:0] detections_q;
  logic       [        15:0] dropped_q;
  logic                      overflow_q;
  logic                      own_axi_error_q;
  logic       [        15:0] requests_out_q;  // queued or issued, done not yet returned
  header_t                   header;
  logic       [2*HALF_W-1:0] header_bits;
  err_flags_t                header_err;
  // Only the sizes, the compress bit and the MIMO mode of the profile go into the header
  /* verilator lint_off UNUSEDSIGNAL */
  profile_t                  frame_prof;
  /* verilator lint_on UNUSEDSIGNAL */

  assign frame_prof = ctx_i[frame_slot_q].prof;

  always_comb begin
    header_err = slot_err_i[frame_slot_q];
    header_err.axi_error = header_err.axi_error | own_axi_error_q;
    header_err.list_overflow = header_err.list_overflow | overflow_q;
    header_err.adc_saturation = header_err.adc_saturation | (slot_sat_i[frame_slot_q] != '0);
    header_err.reserved = '0;

    header.frame = 32'(frame_num_q);
    header.records = records_q;
    header.detections = 32'(detections_q);
    header.dropped = 32'(dropped_q);
    header.errors = 32'(header_err);
    header.profile = {
      slot_runs_i[frame_slot_q],
      2'd0,
      (frame_prof.mimo == MIMO_DDM) ? frame_prof.ddm_bands : 3'd0,
      frame_prof.mimo,
      frame_prof.compress,
      frame_slot_q,
      frame_prof.l_log2,
      frame_prof.n_log2
    };
    header.adc_saturation = slot_sat_i[frame_slot_q];
    header.magic = HEADER_MAGIC;
  end

  assign header_bits = header;

  // RECORD INPUT
  // Records enter through a skid register, so that rec_ready_o comes straight from a flop and no
  // output depends on rec_valid_i or rec_i in the same cycle.
  logic      rec_valid;
  rec_beat_t rec_beat;
  logic      rec_take;

  sgr_skid #(
    .WIDTH($bits(rec_beat_t))
  ) u_rec_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (rec_valid_i),
    .in_ready_o (rec_ready_o),
    .in_data_i  (rec_i),
    .out_valid_o(rec_valid),
    .out_ready_i(rec_take),
    .out_data_o (rec_beat)
  );

  // SEQUENCER
  logic                  place_record;
  logic      [OFF_W-1:0] place_beat;
  logic                  flush_cur;
  logic                  close_burst;
  logic                  header_split;
  /* verilator lint_off UNUSEDSIGNAL */
  ring_ptr_t             header_second;  // wrap bit unused, the offset places the beat
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [      4:0] burst_beats_after;

  assign place_beat        = {pos_q.offset[OFF_W-1:5], 5'd0};
  assign header_split      = header_q.offset[4];
  assign header_second     = ptr_advance(header_q, OFF_W'(16), size);
  assign burst_beats_after = burst_beats_q + 5'(flush_cur);

  always_comb begin
    state_d        = state_q;
    rec_take       = 1'b0;
    place_record   = 1'b0;
    reserve_record = 1'b0;
    reserve_header = 1'b0;
    flush_cur      = 1'b0;
    close_burst    = 1'b0;
    beat_push      = 1'b0;
    beat_in        = cur_beat_q;
    req_push       = 1'b0;
    req_in.addr    = ring_base_i + addr_t'(burst_offset_q);
    req_in.len     = BURST_LEN_W'(burst_beats_after - 1'b1);

    unique case (state_q)
      PC_IDLE: begin
        if (rec_valid && (rec_beat.kind == TOKEN_START)) begin
          rec_take = 1'b1;
          state_d  = PC_RESERVE;
        end else if (rec_valid) begin
          rec_take = 1'b1;  // stray record outside a frame is dropped
        end
      end

      PC_RESERVE: begin
        if (room_header) begin
          reserve_header = 1'b1;
          state_d        = PC_RECORDS;
        end
      end

      PC_RECORDS: begin
        if (rec_valid && (rec_beat.kind == TOKEN_ENTRY)) begin
          if (room_record && queue_room) begin
            rec_take       = 1'b1;
            place_record   = 1'b1;
            reserve_record = 1'b1;
            // A record in another beat first moves the current beat to the queue
            if (cur_valid_q && (cur_offset_q != place_beat)) begin
              flush_cur = 1'b1;
              beat_push = 1'b1;
              if ((place_beat != cur_offset_q + OFF_W'(32)) || (burst_beats_after == 5'(RECORD_BURST))) begin
                close_burst = 1'b1;
                req_push    = 1'b1;
              end
            end
          end
        end else if (rec_valid && (rec_beat.kind == TOKEN_END)) begin
          rec_take = 1'b1;
          state_d  = PC_FLUSH;
        end else if (rec_valid) begin
          rec_take = 1'b1;
        end
      end

      PC_FLUSH: begin
        if (queue_room) begin
          if (cur_valid_q) begin
            flush_cur   = 1'b1;
            close_burst = 1'b1;
            beat_push   = 1'b1;
            req_push    = 1'b1;
          end
          state_d = PC_HEADER;
        end
      end

      // Header once the frame is Doppler-complete; a header across a beat goes as two writes
      PC_HEADER: begin
        if (dop_done_i[frame_slot_q] && queue_room) begin
          beat_push   = 1'b1;
          req_push    = 1'b1;
          req_in.addr = ring_base_i + addr_t'({header_q.offset[OFF_W-1:5], 5'd0});
          req_in.len  = '0;
          if (header_split) begin
            beat_in.data = {header_bits[HALF_W-1:0], {HALF_W{1'b0}}};
            beat_in.strb = {{(AXI_STRB_W / 2) {1'b1}}, {(AXI_STRB_W / 2) {1'b0}}};
            state_d      = PC_HEADER_SECOND;
          end else begin
            beat_in.data = header_bits;
            beat_in.strb = '1;
            state_d      = PC_DRAIN;
          end
        end
      end

      PC_HEADER_SECOND: begin
        if (queue_room) begin
          beat_push    = 1'b1;
          req_push     = 1'b1;
          req_in.addr  = ring_base_i + addr_t'({header_second.offset[OFF_W-1:5], 5'd0});
          req_in.len   = '0;
          beat_in.data = {{HALF_W{1'b0}}, header_bits[2*HALF_W-1:HALF_W]};
          beat_in.strb = {{(AXI_STRB_W / 2) {1'b0}}, {(AXI_STRB_W / 2) {1'b1}}};
          state_d      = PC_DRAIN;
        end
      end

      PC_DRAIN: begin
        if (requests_out_q == '0) begin
          state_d = PC_IDLE;
        end
      end

      default: begin
        state_d = PC_IDLE;
      end
    endcase
  end

  assign ring_full_o = ((state_q == PC_RESERVE) && !room_header && (hold_q == '0))
                    || ((state_q == PC_RECORDS) && rec_valid && (rec_beat.kind == TOKEN_ENTRY)
                        && !room_record && (hold_q == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= PC_IDLE;
      pos_q           <= '0;
      published_q     <= '0;
      header_q        <= '0;
      cur_valid_q     <= 1'b0;
      cur_offset_q    <= '0;
      cur_beat_q      <= '0;
      burst_offset_q  <= '0;
      burst_beats_q   <= '0;
      frame_slot_q    <= 1'b0;
      frame_num_q     <= '0;
      records_q       <= '0;
      detections_q    <= '0;
      dropped_q       <= '0;
      overflow_q      <= 1'b0;
      own_axi_error_q <= 1'b0;
    end else begin
      state_q <= state_d;

      if ((state_q == PC_IDLE) && rec_take && (rec_beat.kind == TOKEN_START)) begin
        frame_slot_q    <= rec_beat.slot;
        frame_num_q     <= rec_beat.frame;
        records_q       <= '0;
        detections_q    <= '0;
        dropped_q       <= '0;
        overflow_q      <= 1'b0;
        own_axi_error_q <= 1'b0;
      end

      if ((state_q == PC_RECORDS) && rec_take && (rec_beat.kind == TOKEN_END)) begin
        detections_q <= rec_beat.detections;
        dropped_q    <= rec_beat.dropped;
        overflow_q   <= rec_beat.overflow;
      end

      if (reserve_header) begin
        header_q <= pos_q;
        pos_q    <= ptr_advance(pos_q, OFF_W'(32), size);
      end

      // Records into the current beat
      if (place_record) begin
        pos_q     <= ptr_advance(pos_q, OFF_W'(16), size);
        records_q <= records_q + 1'b1;
        if (!cur_valid_q || flush_cur) begin
          cur_beat_q.data <= '0;
          cur_beat_q.strb <= '0;
          cur_offset_q    <= place_beat;
          if (!cur_valid_q || close_burst) begin
            burst_offset_q <= place_beat;
          end
        end
        cur_valid_q <= 1'b1;
        if (pos_q.offset[4]) begin
          cur_beat_q.data[HALF_W+:HALF_W]             <= rec_beat.rec;
          cur_beat_q.strb[AXI_STRB_W/2+:AXI_STRB_W/2] <= '1;
        end else begin
          cur_beat_q.data[0+:HALF_W]       <= rec_beat.rec;
          cur_beat_q.strb[0+:AXI_STRB_W/2] <= '1;
        end
      end else if (flush_cur) begin
        cur_valid_q <= 1'b0;
      end

      if (close_burst) begin
        burst_beats_q <= '0;
      end else if (flush_cur) begin
        burst_beats_q <= burst_beats_q + 1'b1;
      end

      if (wr_done_i && wr_err_i) begin
        own_axi_error_q <= 1'b1;
      end

      if ((state_q == PC_DRAIN) && (state_d == PC_IDLE)) begin
        published_q <= pos_q;
      end
    end
  end

  // Requests queued or issued and not yet completed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requests_out_q <= '0;
    end else begin
      requests_out_q <= requests_out_q + 16'(req_push) - 16'(wr_done_i);
    end
  end

  assign ring_wr_ptr_o   = published_q;
  // Formed from flops alone, so that no input reaches the port in the same cycle
  assign hdr_done_o      = (state_q == PC_DRAIN) && (requests_out_q == '0);
  assign hdr_done_slot_o = frame_slot_q;

  // ASSERTIONS
  `SGR_ASSERT(beat_push_has_room, beat_push |-> beat_in_ready)
  `SGR_ASSERT(req_push_has_room, req_push |-> req_in_ready)
  `SGR_ASSERT(pop_has_beat, wr_data_pop_i |-> beat_valid)
  `SGR_ASSERT(done_has_request, wr_done_i |-> (requests_out_q != '0))
  `SGR_ASSERT(
      burst_within_sixteen,
      (req_push && ((state_q == PC_RECORDS) || (state_q == PC_FLUSH))) |-> ((burst_beats_after != '0) && (burst_beats_after <= 5'(RECORD_BURST))))
  `SGR_ASSERT(request_stable, (wr_req_valid_o && !wr_req_ready_i) |=> $stable(wr_req_o))

endmodule
