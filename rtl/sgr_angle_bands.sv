// Band powers and empty-band decision of a Doppler-division snapshot, accumulated as beats land.
`include "sgr_assert.svh"

module sgr_angle_bands
  import sgr_pkg::*;
#(
  localparam int unsigned SNAP_BEAT_W  = $clog2(SNAP_SAMPLES * 4 / (AXI_DATA_W / 8)),
  localparam int unsigned WORD_SAMPLES = AXI_DATA_W / 32
) (
  input logic clk_i,
  input logic rst_ni,
  input frame_ctx_t [1:0] ctx_i,
  // BUFFER FILL
  input logic clear_i,
  input logic clear_buf_i,
  input logic [1:0] buf_slot_i,
  input logic [1:0][LOOP_W-1:0] buf_doppler_i,
  // LANDED SAMPLES
  input logic land_valid_i,
  input logic land_buf_i,
  input logic [SNAP_BEAT_W-1:0] land_word_i,  // first 8-sample word
  input logic land_wide_i,  // 16 samples, else 8
  input logic land_last_i,  // last beat of the snapshot
  input cplx_t [2*WORD_SAMPLES-1:0] land_data_i,
  // DECISIONS IN BUFFER ORDER
  output logic decided_o,
  output logic decided_buf_o,
  output logic [1:0][DDM_BAND_W-1:0] shift_o,  // q* of each buffer
  output logic dec_valid_o,
  input logic dec_ready_i,
  output logic [LOOP_W-1:0] dec_doppler_o,
  output logic dec_ambig_o
);

  localparam int unsigned LANES = 2 * WORD_SAMPLES;
  localparam int unsigned GROUP = 4;  // samples of one band in every build
  localparam int unsigned GROUPS = LANES / GROUP;
  localparam int unsigned SLOTS = LANES / NUM_RX;  // bands of a wide landing
  localparam int unsigned RAW_SLOTS = (WORD_SAMPLES > NUM_RX) ? WORD_SAMPLES / NUM_RX : 1;
  localparam int unsigned GROUPS_PER_SLOT = NUM_RX / GROUP;
  localparam int unsigned MAG_W = 2 * SAMPLE_W;
  localparam int unsigned GROUP_W = MAG_W + $clog2(GROUP);
  localparam int unsigned BAND_W = MAG_W + RX_W;  // 36 bits in the default build
  localparam int unsigned SCORE_W = 40;
  localparam int unsigned Q_W = DDM_BAND_W;
  localparam int unsigned TREE_PART = 4;

  // LANE MAGNITUDES
  function automatic logic [MAG_W-1:0] magnitude(cplx_t sample);
    logic signed [MAG_W-1:0] wide_i;
    logic signed [MAG_W-1:0] wide_q;
    wide_i = MAG_W'(sample.i);
    wide_q = MAG_W'(sample.q);
    return MAG_W'(wide_i * wide_i) + MAG_W'(wide_q * wide_q);
  endfunction

  logic mag_valid_q;
  logic mag_buf_q;
  logic mag_wide_q;
  logic mag_last_q;
  logic [SNAP_BEAT_W-1:0] mag_word_q;
  logic [LANES-1:0][MAG_W-1:0] mag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_valid_q <= 1'b0;
      mag_last_q  <= 1'b0;
    end else begin
      mag_valid_q <= land_valid_i;
      mag_last_q  <= land_valid_i && land_last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (land_valid_i) begin
      mag_buf_q  <= land_buf_i;
      mag_wide_q <= land_wide_i;
      mag_word_q <= land_word_i;
      for (int unsigned k = 0; k < LANES; k++) begin
        mag_q[k] <= (land_wide_i || k < WORD_SAMPLES) ? magnitude(land_data_i[k]) : '0;
      end
    end
  end

  // GROUP SUMS
  logic group_valid_q;
  logic group_buf_q;
  logic group_wide_q;
  logic group_last_q;
  logic [SNAP_BEAT_W-1:0] group_word_q;
  logic [GROUPS-1:0][GROUP_W-1:0] group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= 1'b0;
      group_last_q  <= 1'b0;
    end else begin
      group_valid_q <= mag_valid_q;
      group_last_q  <= mag_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mag_valid_q) begin
      group_buf_q  <= mag_buf_q;
      group_wide_q <= mag_wide_q;
      group_word_q <= mag_word_q;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        group_q[g] <= GROUP_W'(mag_q[GROUP*g]) + GROUP_W'(mag_q[GROUP*g+1])
            + GROUP_W'(mag_q[GROUP*g+2]) + GROUP_W'(mag_q[GROUP*g+3]);
      end
    end
  end

  // BAND SLOT SUMS
  logic slot_valid_q;
  logic slot_buf_q;
  logic slot_last_q;
  logic [SLOTS-1:0] slot_used_q;
  logic [DDM_BAND_W-1:0] slot_band_q;  // band of slot 0
  logic [SLOTS-1:0][BAND_W-1:0] slot_q;
  logic [SNAP_BEAT_W+3:0] group_sample;

  assign group_sample = (SNAP_BEAT_W + 4)'(group_word_q) * (SNAP_BEAT_W + 4)'(WORD_SAMPLES);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
      slot_last_q  <= 1'b0;
    end else begin
      slot_valid_q <= group_valid_q;
      slot_last_q  <= group_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (group_valid_q) begin
      slot_buf_q  <= group_buf_q;
      slot_band_q <= DDM_BAND_W'(group_sample >> RX_W);
      for (int unsigned t = 0; t < SLOTS; t++) begin
        logic [BAND_W-1:0] sum;
        sum = '0;
        for (int unsigned g = 0; g < GROUPS_PER_SLOT; g++) begin
          sum = sum + BAND_W'(group_q[t*GROUPS_PER_SLOT+g]);
        end
        slot_q[t] <= sum;
        slot_used_q[t] <= group_wide_q || t < RAW_SLOTS;
      end
    end
  end

  // ACCUMULATE
  logic [1:0][DDM_BANDS_MAX-1:0][BAND_W-1:0] band_q;
  logic [1:0] done_q;  // last beat added, not yet decided
  logic dec_buf_q;  // buffer decided next
  logic push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      band_q <= '0;
      done_q <= '0;
    end else begin
      for (int unsigned b = 0; b < 2; b++) begin
        if (push && dec_buf_q == 1'(b)) begin
          done_q[b] <= 1'b0;
        end
        if (clear_i && clear_buf_i == 1'(b)) begin
          band_q[b] <= '0;
          done_q[b] <= 1'b0;
        end else if (slot_valid_q && slot_buf_q == 1'(b)) begin
          for (int unsigned m = 0; m < DDM_BANDS_MAX; m++) begin
            logic [BAND_W-1:0] add;
            add = '0;
            for (int unsigned t = 0; t < SLOTS; t++) begin
              if (slot_used_q[t] && slot_band_q + DDM_BAND_W'(t) == DDM_BAND_W'(m)) begin
                add = add | slot_q[t];
              end
            end
            band_q[b][m] <= band_q[b][m] + add;
          end
          if (slot_last_q) begin
            done_q[b] <= 1'b1;
          end
        end
      end
    end
  end

  // DECISION SEQUENCE
  typedef enum logic [2:0] {
    DEC_WAIT,
    DEC_SCAN,
    DEC_DRAIN,
    DEC_FLAG,
    DEC_PUSH
  } dec_state_e;

  dec_state_e state_q;
  /* verilator lint_off UNUSEDSIGNAL */
  profile_t prof;  // DDM fields and l_log2 only
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DDM_BANDS_MAX-1:0] below_m;
  logic [DDM_BANDS_MAX-1:0] mask_q;  // bands summed into S_q
  logic [Q_W-1:0] q_q;
  logic [Q_W-1:0] last_band;  // M - 1
  logic scan_last;
  logic compare_last;
  logic [Q_W-1:0] best_q;
  logic [SCORE_W-1:0] first_q;  // S1
  logic [SCORE_W-1:0] second_q;  // S2
  logic ambig_q;
  logic [LOOP_W-1:0] doppler_q;

  assign prof = ctx_i[buf_slot_i[dec_buf_q]].prof;
  assign below_m = DDM_BANDS_MAX'((32'd1 << (32'd1 << prof.ddm_bands)) - 32'd1);
  assign last_band = Q_W'((32'd1 << prof.ddm_bands) - 32'd1);
  assign scan_last = (q_q == last_band);
  assign push = dec_valid_o && dec_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DEC_WAIT;
      dec_buf_q <= 1'b0;
      mask_q <= '0;
      q_q <= '0;
    end else begin
      case (state_q)
        DEC_WAIT: begin
          if (done_q[dec_buf_q]) begin
            mask_q <= ddm_empty_bands(prof.ddm_bands, prof.tx_enable, prof.tx_band);
            q_q <= '0;
            state_q <= (prof.mimo == MIMO_DDM) ? DEC_SCAN : DEC_PUSH;
          end
        end
        DEC_SCAN: begin
          // rotate the empty-band mask one band up, modulo M
          mask_q <= ((mask_q << 1) | DDM_BANDS_MAX'(mask_q[last_band])) & below_m;
          q_q <= q_q + Q_W'(1);
          if (scan_last) begin
            state_q <= DEC_DRAIN;
          end
        end
        DEC_DRAIN: begin
          if (compare_last) begin
            state_q <= DEC_FLAG;
          end
        end
        DEC_FLAG: state_q <= DEC_PUSH;
        DEC_PUSH: begin
          if (push) begin
            state_q   <= DEC_WAIT;
            dec_buf_q <= !dec_buf_q;
          end
        end
        default:  state_q <= DEC_WAIT;
      endcase
    end
  end

  // EMPTY-BAND SUMS, TWO TREE STAGES
  logic part_valid_q;
  logic part_last_q;
  logic part_first_q;
  logic [Q_W-1:0] part_index_q;
  logic [TREE_PART-1:0][SCORE_W-1:0] part_q;
  logic sum_valid_q;
  logic sum_last_q;
  logic sum_first_q;
  logic [Q_W-1:0] sum_index_q;
  logic [SCORE_W-1:0] sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q <= 1'b0;
      part_last_q  <= 1'b0;
      sum_valid_q  <= 1'b0;
      sum_last_q   <= 1'b0;
    end else begin
      part_valid_q <= (state_q == DEC_SCAN);
      part_last_q  <= (state_q == DEC_SCAN) && scan_last;
      sum_valid_q  <= part_valid_q;
      sum_last_q   <= part_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == DEC_SCAN) begin
      part_first_q <= (q_q == '0);
      part_index_q <= q_q;
      for (int unsigned p = 0; p < TREE_PART; p++) begin
        logic [SCORE_W-1:0] sum;
        sum = '0;
        for (
            int unsigned m = p * DDM_BANDS_MAX / TREE_PART;
            m < (p + 1) * DDM_BANDS_MAX / TREE_PART;
            m++
        ) begin
          sum = sum + (mask_q[m] ? SCORE_W'(band_q[dec_buf_q][m]) : '0);
        end
        part_q[p] <= sum;
      end
    end
    if (part_valid_q) begin
      sum_first_q <= part_first_q;
      sum_index_q <= part_index_q;
      sum_q <= part_q[0] + part_q[1] + part_q[2] + part_q[3];
    end
  end

  // SMALLEST AND SECOND SMALLEST SUM
  // Ties go to the second sum, so the lowest q keeps the minimum.
  assign compare_last = sum_valid_q && sum_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_q   <= '0;
      first_q  <= '0;
      second_q <= '0;
    end else if (state_q == DEC_WAIT) begin
      best_q <= '0;
    end else if (sum_valid_q) begin
      if (sum_first_q) begin
        best_q   <= sum_index_q;
        first_q  <= sum_q;
        second_q <= '1;
      end else if (sum_q < first_q) begin
        best_q   <= sum_index_q;
        first_q  <= sum_q;
        second_q <= first_q;
      end else if (sum_q < second_q) begin
        second_q <= sum_q;
      end
    end
  end

  // AMBIGUITY FLAG AND DOPPLER BIN
  logic [NLOG2_W-1:0] fold_log2;

  assign fold_log2 = prof.l_log2 - NLOG2_W'(prof.ddm_bands);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ambig_q   <= 1'b0;
      doppler_q <= '0;
    end else if (state_q == DEC_FLAG) begin
      ambig_q   <= (second_q >> prof.ddm_ambig_shift) <= first_q;
      doppler_q <= buf_doppler_i[dec_buf_q] + (LOOP_W'(best_q) << fold_log2);
    end else if (state_q == DEC_WAIT) begin
      ambig_q   <= 1'b0;
      doppler_q <= buf_doppler_i[dec_buf_q];
    end
  end

  assign dec_valid_o   = (state_q == DEC_PUSH);
  assign dec_doppler_o = doppler_q;
  assign dec_ambig_o   = ambig_q;

  // SHIFT OF EACH BUFFER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_o <= '0;
      decided_o <= 1'b0;
      decided_buf_o <= 1'b0;
    end else begin
      decided_o <= push;
      decided_buf_o <= dec_buf_q;
      if (push) begin
        shift_o[dec_buf_q] <= best_q;
      end
    end
  end

  // CHECKS
  `SGR_ASSERT_INIT(rx_whole_groups, NUM_RX % GROUP == 0 && LANES % NUM_RX == 0)
  `SGR_ASSERT_INIT(bands_fit, 32'(BAND_W) >= 2 * SAMPLE_W + RX_W && SCORE_W >= BAND_W + 4)
  `SGR_ASSERT_KNOWN(dec_valid_known, dec_valid_o)
  `SGR_ASSERT(dec_held, dec_valid_o && !dec_ready_i |=> dec_valid_o && $stable
                        ({dec_doppler_o, dec_ambig_o}))
  `SGR_ASSERT(
      clear_of_idle,
      clear_i |-> !(mag_valid_q && mag_buf_q == clear_buf_i) && !(group_valid_q && group_buf_q == clear_buf_i) && !(slot_valid_q && slot_buf_q == clear_buf_i))
  `SGR_ASSERT(landing_after_clear, land_valid_i |-> !done_q[land_buf_i])
  `SGR_ASSERT(decision_of_ddm, state_q == DEC_SCAN |-> prof.mimo == MIMO_DDM)
  `SGR_COVER(ambiguous, state_q == DEC_FLAG && (second_q >> prof.ddm_ambig_shift) <= first_q)
  `SGR_COVER(tie, state_q == DEC_FLAG && second_q == first_q)

endmodule
