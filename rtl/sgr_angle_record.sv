// Record assembly of the angle engine: list tokens in order, SNR, peak results and frame errors.
`include "sgr_assert.svh"

module sgr_angle_record
  import sgr_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  // TOKENS IN LIST ORDER
  input  logic                                 tok_valid_i,
  output logic                                 tok_ready_o,
  input  det_beat_t                            tok_i,
  // BAND DECISIONS IN LIST ORDER
  input  logic                                 dec_valid_i,
  output logic                                 dec_ready_o,
  input  logic       [LOOP_W-1:0]              dec_doppler_i,
  input  logic                                 dec_ambig_i,
  // PEAK RESULTS
  output logic                                 credit_o,
  input  logic                                 take_i,
  input  logic                                 res_valid_i,
  input  logic                                 res_second_i,
  input  logic                                 res_ovf_i,
  input  logic       [       1:0][ANGLE_W-1:0] res_azimuth_i,
  input  logic       [       1:0][ANGLE_W-1:0] res_elevation_i,
  // GATHER EVENTS
  input  logic                                 end_done_i,
  input  logic                                 axi_err_i,
  input  logic                                 axi_err_slot_i,
  input  logic                                 format_err_i,
  input  logic                                 format_err_slot_i,
  // RECORDS
  output logic                                 rec_valid_o,
  input  logic                                 rec_ready_i,
  output rec_beat_t                            rec_o,
  // FRAME ERRORS
  output logic                                 err_valid_o,
  output logic                                 err_slot_o,
  output err_flags_t                           err_flags_o
);

  localparam int unsigned TOKEN_DEPTH = 16;
  localparam int unsigned RESULT_DEPTH = 4;
  localparam int unsigned CREDIT_W = $clog2(RESULT_DEPTH + 1);
  localparam int unsigned ENDS_W = $clog2(TOKEN_DEPTH + 2);
  localparam int unsigned LG_W = 9;

  typedef struct packed {
    logic [LOOP_W-1:0] doppler;
    logic ambig;
  } decision_t;

  typedef struct packed {
    logic second;
    logic ovf;
    logic [1:0][ANGLE_W-1:0] azimuth;
    logic [1:0][ANGLE_W-1:0] elevation;
  } result_t;

  typedef enum logic [3:0] {
    REC_IDLE,
    REC_START,
    REC_MSB,
    REC_LOG,
    REC_SNR,
    REC_WAIT,
    REC_FIRST,
    REC_SECOND,
    REC_END
  } rec_state_e;

  // QUEUES
  logic tok_out_valid;
  logic tok_pop;
  det_beat_t tok_head;
  logic res_ready;
  logic res_out_valid;
  logic res_pop;
  result_t res_in;
  result_t res_head;

  sgr_fifo #(
    .WIDTH($bits(det_beat_t)),
    .DEPTH(TOKEN_DEPTH)
  ) u_tokens (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (tok_valid_i),
    .in_ready_o (tok_ready_o),
    .in_data_i  (tok_i),
    .out_valid_o(tok_out_valid),
    .out_ready_i(tok_pop),
    .out_data_o (tok_head),
    .count_o    ()
  );

  assign res_in = '{
          second: res_second_i,
          ovf: res_ovf_i,
          azimuth: res_azimuth_i,
          elevation: res_elevation_i
      };

  sgr_fifo #(
    .WIDTH($bits(result_t)),
    .DEPTH(RESULT_DEPTH)
  ) u_results (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (res_valid_i),
    .in_ready_o (res_ready),
    .in_data_i  (res_in),
    .out_valid_o(res_out_valid),
    .out_ready_i(res_pop),
    .out_data_o (res_head),
    .count_o    ()
  );

  // Every snapshot is decided before its walk, so a detection's decision is
  // queued long before its result.
  logic dec_out_valid;
  decision_t dec_in;
  decision_t dec_head;

  assign dec_in = '{doppler: dec_doppler_i, ambig: dec_ambig_i};

  sgr_fifo #(
    .WIDTH($bits(decision_t)),
    .DEPTH(TOKEN_DEPTH)
  ) u_decisions (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (dec_valid_i),
    .in_ready_o (dec_ready_o),
    .in_data_i  (dec_in),
    .out_valid_o(dec_out_valid),
    .out_ready_i(res_pop),
    .out_data_o (dec_head),
    .count_o    ()
  );

  // RESULT SPACE
  // A detection takes a credit when its elevation pass starts, so the peak
  // stage, which cannot stall, always finds room for its result.
  logic [CREDIT_W-1:0] reserved_q;

  assign credit_o = reserved_q < CREDIT_W'(RESULT_DEPTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + CREDIT_W'(take_i) - CREDIT_W'(res_pop);
    end
  end

  // SEQUENCE
  rec_state_e state_q;
  /* verilator lint_off UNUSEDSIGNAL */
  det_beat_t cur_q;  // the kind is decoded at the queue head
  /* verilator lint_on UNUSEDSIGNAL */
  logic [15:0] detections_q;
  logic [ENDS_W-1:0] ends_q;
  logic rec_fire;
  logic last_record;
  logic end_ready;
  logic ovf_event;

  assign rec_fire = rec_valid_o && rec_ready_i;
  assign tok_pop = (state_q == REC_IDLE) && tok_out_valid;
  assign last_record = (state_q == REC_SECOND) || (state_q == REC_FIRST && !res_head.second);
  assign res_pop = rec_fire && last_record;
  assign ovf_event = (state_q == REC_WAIT) && res_out_valid && res_head.ovf;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= REC_IDLE;
      detections_q <= '0;
      ends_q <= '0;
    end else begin
      ends_q <= ends_q + ENDS_W'(end_done_i) - ENDS_W'(rec_fire && state_q == REC_END);
      case (state_q)
        REC_IDLE: begin
          if (tok_pop) begin
            case (tok_head.kind)
              TOKEN_START: state_q <= REC_START;
              TOKEN_ENTRY: state_q <= REC_MSB;
              default:     state_q <= REC_END;
            endcase
          end
        end
        REC_START: begin
          if (rec_fire) begin
            state_q <= REC_IDLE;
            detections_q <= '0;
          end
        end
        REC_MSB: state_q <= REC_LOG;
        REC_LOG: state_q <= REC_SNR;
        REC_SNR: state_q <= REC_WAIT;
        REC_WAIT: begin
          if (res_out_valid) begin
            state_q <= REC_FIRST;
          end
        end
        REC_FIRST: begin
          if (rec_fire) begin
            state_q <= res_head.second ? REC_SECOND : REC_IDLE;
            detections_q <= res_head.second ? detections_q : detections_q + 16'd1;
          end
        end
        REC_SECOND: begin
          if (rec_fire) begin
            state_q <= REC_IDLE;
            detections_q <= detections_q + 16'd1;
          end
        end
        REC_END: begin
          if (rec_fire) begin
            state_q <= REC_IDLE;
          end
        end
        default: state_q <= REC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (tok_pop) begin
      cur_q <= tok_head;
    end
  end

  // SNR
  function automatic logic [4:0] msb_index(logic [POWER_W-1:0] value);
    logic [4:0] index;
    index = '0;
    for (int unsigned b = 0; b < POWER_W; b++) begin
      if (value[b]) begin
        index = 5'(b);
      end
    end
    return index;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LG_W-1:0] log_value(logic [POWER_W-1:0] value, logic [4:0] msb);
    logic [POWER_W-1:0] normal;
    normal = value << (5'd31 - msb);
    return (value == '0) ? '0 : {msb, normal[30:27]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [4:0] msb_power_q;
  logic [4:0] msb_noise_q;
  logic [LG_W-1:0] lg_power_q;
  logic [LG_W-1:0] lg_noise_q;
  logic [15:0] snr_q;

  always_ff @(posedge clk_i) begin
    if (state_q == REC_MSB) begin
      msb_power_q <= msb_index(cur_q.det.power);
      msb_noise_q <= msb_index(cur_q.det.noise);
    end
    if (state_q == REC_LOG) begin
      lg_power_q <= log_value(cur_q.det.power, msb_power_q);
      lg_noise_q <= log_value(cur_q.det.noise, msb_noise_q);
    end
    if (state_q == REC_SNR) begin
      snr_q <= (lg_power_q > lg_noise_q) ? 16'(lg_power_q - lg_noise_q) : '0;
    end
  end

  // RECORD BEAT
  logic peak_index;

  assign peak_index = (state_q == REC_SECOND);

  always_comb begin
    rec_o = '0;
    rec_o.frame = cur_q.frame;
    rec_o.slot = cur_q.slot;
    case (state_q)
      REC_START: rec_o.kind = TOKEN_START;
      REC_END: begin
        rec_o.kind = TOKEN_END;
        rec_o.detections = detections_q;
        rec_o.dropped = cur_q.dropped;
        rec_o.overflow = cur_q.overflow;
      end
      default: begin
        rec_o.kind = TOKEN_ENTRY;
        rec_o.rec.range = 10'(cur_q.det.range);
        rec_o.rec.doppler = 8'(dec_head.doppler);
        rec_o.rec.peak = peak_index;
        rec_o.rec.flags[0] = !peak_index && res_head.second;
        rec_o.rec.flags[1] = res_head.ovf;
        rec_o.rec.flags[2] = dec_head.ambig;
        rec_o.rec.azimuth = res_head.azimuth[peak_index];
        rec_o.rec.elevation = res_head.elevation[peak_index];
        rec_o.rec.snr = snr_q;
        rec_o.rec.power = cur_q.det.power;
      end
    endcase
  end

  // FRAME ERRORS
  // Flags collect per slot and leave one slot per cycle. END waits until its
  // slot has nothing left to report, so the flags precede the frame header.
  err_flags_t [1:0] pending_q;
  err_flags_t [1:0] event_flags;
  logic pick;

  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      event_flags[s] = '0;
      event_flags[s].axi_error = axi_err_i && (axi_err_slot_i == 1'(s));
      event_flags[s].cube_format = format_err_i && (format_err_slot_i == 1'(s));
      event_flags[s].angle_overflow = ovf_event && (cur_q.slot == 1'(s));
    end
  end

  assign pick = (pending_q[0] == '0);
  assign end_ready = (ends_q != '0) && (pending_q[cur_q.slot] == '0)
      && (event_flags[cur_q.slot] == '0);
  assign rec_valid_o = (state_q == REC_START) || (state_q == REC_FIRST)
      || (state_q == REC_SECOND) || ((state_q == REC_END) && end_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= '0;
      err_valid_o <= 1'b0;
      err_slot_o  <= 1'b0;
      err_flags_o <= '0;
    end else begin
      err_valid_o <= (pending_q[pick] != '0);
      err_slot_o  <= pick;
      err_flags_o <= pending_q[pick];
      for (int unsigned s = 0; s < 2; s++) begin
        pending_q[s] <= ((pick == 1'(s)) ? '0 : pending_q[s]) | event_flags[s];
      end
    end
  end

  // CHECKS
  `SGR_COVER(credits_used_up, !credit_o)
  `SGR_COVER(two_slots_pending, pending_q[0] != '0 && pending_q[1] != '0)
  `SGR_ASSERT_KNOWN(rec_valid_known, rec_valid_o)
  `SGR_ASSERT(rec_held, rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(rec_o))
  `SGR_ASSERT(result_has_room, res_valid_i |-> res_ready)
  `SGR_ASSERT(decision_before_result, res_out_valid |-> dec_out_valid)
  `SGR_ASSERT(result_reserved, res_valid_i |-> reserved_q != '0)
  `SGR_ASSERT(credit_bound, 32'(reserved_q) <= RESULT_DEPTH)
  `SGR_ASSERT(end_count_bound, 32'(ends_q) <= TOKEN_DEPTH + 1)

endmodule
