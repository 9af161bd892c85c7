// CFAR thresholds, tests and noise estimate of one cell per cycle.
module sgr_cfar_threshold
  import sgr_pkg::*;
#(
  localparam int unsigned TSUM_W  = POWER_W + 4,
  localparam int unsigned ALPHA_W = 16
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  // CELL OR TOKEN
  input  logic                     in_valid_i,
  input  token_e                   in_kind_i,
  input  logic       [FRAME_W-1:0] in_frame_i,
  input  logic                     in_slot_i,
  input  logic       [RANGE_W-1:0] in_range_i,
  input  logic       [ LOOP_W-1:0] in_doppler_i,
  input  logic       [POWER_W-1:0] in_power_i,
  input  logic       [ TSUM_W-1:0] in_left_i,
  input  logic       [ TSUM_W-1:0] in_right_i,
  input  logic       [POWER_W-1:0] in_x_i,
  input  logic                     in_peak_i,
  // PROFILE OF THE CELL'S FRAME
  input  logic                     doppler_en_i,
  input  logic                     range_en_i,
  input  logic                     peak_en_i,
  input  cfar_mode_e               mode_i,
  input  logic       [ALPHA_W-1:0] alpha_d_i,
  input  logic       [ALPHA_W-1:0] alpha_r_i,
  // STAGE OCCUPANCY
  output logic                     est_valid_o,
  output logic                     prod_valid_o,
  output logic                     thr_valid_o,
  // RESULT
  output logic                     out_push_o,
  output det_beat_t                out_beat_o
);

  `include "sgr_assert.svh"

  localparam int unsigned EST_W = TSUM_W + 1;
  localparam int unsigned TD_W = EST_W + ALPHA_W - 8;
  localparam int unsigned TR_W = POWER_W + ALPHA_W - 8;
  localparam int unsigned PART_W = 13;  // estimate bits per partial product
  localparam int unsigned HIGH_W = EST_W - 2 * PART_W;
  localparam int unsigned HALF_W = POWER_W / 2;

  typedef struct packed {
    token_e             kind;
    logic [FRAME_W-1:0] frame;
    logic               slot;
    logic [RANGE_W-1:0] range;
    logic [LOOP_W-1:0]  doppler;
    logic [POWER_W-1:0] power;
    logic               peak;
    logic               doppler_en;
    logic               range_en;
    logic               peak_en;
  } item_t;

  item_t in_item;

  assign in_item = '{
          kind: in_kind_i,
          frame: in_frame_i,
          slot: in_slot_i,
          range: in_range_i,
          doppler: in_doppler_i,
          power: in_power_i,
          peak: in_peak_i,
          doppler_en: doppler_en_i,
          range_en: range_en_i,
          peak_en: peak_en_i
      };

  // ESTIMATE AND RANGE PARTIAL PRODUCTS
  logic [  TSUM_W:0] sum;
  logic [TSUM_W-1:0] greater;
  logic [TSUM_W-1:0] smaller;
  logic [ EST_W-1:0] estimate;

  assign sum     = {1'b0, in_left_i} + {1'b0, in_right_i};
  assign greater = (in_left_i > in_right_i) ? in_left_i : in_right_i;
  assign smaller = (in_left_i > in_right_i) ? in_right_i : in_left_i;

  always_comb begin
    unique case (mode_i)
      CFAR_GO: estimate = {greater, 1'b0};
      CFAR_SO: estimate = {smaller, 1'b0};
      default: estimate = sum;
    endcase
  end

  item_t                      est_item_q;
  logic                       est_valid_q;
  logic  [         EST_W-1:0] est_q;
  logic  [       ALPHA_W-1:0] est_alpha_q;
  logic  [HALF_W+ALPHA_W-1:0] range_low_q;
  logic  [HALF_W+ALPHA_W-1:0] range_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_valid_q  <= 1'b0;
      est_item_q   <= '0;
      est_q        <= '0;
      est_alpha_q  <= '0;
      range_low_q  <= '0;
      range_high_q <= '0;
    end else begin
      est_valid_q <= in_valid_i;
      if (in_valid_i) begin
        est_item_q   <= in_item;
        est_q        <= estimate;
        est_alpha_q  <= alpha_d_i;
        range_low_q  <= alpha_r_i * in_x_i[HALF_W-1:0];
        range_high_q <= alpha_r_i * in_x_i[POWER_W-1:HALF_W];
      end
    end
  end

  // DOPPLER PARTIAL PRODUCTS AND RANGE THRESHOLD
  // The 16 x 37 bit product is split into three partial products.
  logic [POWER_W+ALPHA_W-1:0] range_product;

  assign range_product = (POWER_W + ALPHA_W)'(range_low_q)
                       + ((POWER_W + ALPHA_W)'(range_high_q) << HALF_W);

  item_t                      prod_item_q;
  logic                       prod_valid_q;
  logic  [PART_W+ALPHA_W-1:0] part_low_q;
  logic  [PART_W+ALPHA_W-1:0] part_mid_q;
  logic  [HIGH_W+ALPHA_W-1:0] part_high_q;
  logic  [          TR_W-1:0] prod_tr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
      prod_item_q  <= '0;
      part_low_q   <= '0;
      part_mid_q   <= '0;
      part_high_q  <= '0;
      prod_tr_q    <= '0;
    end else begin
      prod_valid_q <= est_valid_q;
      if (est_valid_q) begin
        prod_item_q <= est_item_q;
        part_low_q  <= est_alpha_q * est_q[PART_W-1:0];
        part_mid_q  <= est_alpha_q * est_q[2*PART_W-1:PART_W];
        part_high_q <= est_alpha_q * est_q[EST_W-1:2*PART_W];
        prod_tr_q   <= TR_W'(range_product >> 8);
      end
    end
  end

  // DOPPLER THRESHOLD
  // The low bits of the product are below the threshold's binary point
  /* verilator lint_off UNUSEDSIGNAL */
  logic [EST_W+ALPHA_W-1:0] doppler_product;
  /* verilator lint_on UNUSEDSIGNAL */

  assign doppler_product = (EST_W + ALPHA_W)'(part_low_q)
                         + ((EST_W + ALPHA_W)'(part_mid_q) << PART_W)
                         + ((EST_W + ALPHA_W)'(part_high_q) << (2 * PART_W));

  item_t            thr_item_q;
  logic             thr_valid_q;
  logic  [TD_W-1:0] thr_td_q;
  logic  [TR_W-1:0] thr_tr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thr_valid_q <= 1'b0;
      thr_item_q  <= '0;
      thr_td_q    <= '0;
      thr_tr_q    <= '0;
    end else begin
      thr_valid_q <= prod_valid_q;
      if (prod_valid_q) begin
        thr_item_q <= prod_item_q;
        thr_td_q   <= doppler_product[EST_W+ALPHA_W-1:8];
        thr_tr_q   <= prod_tr_q;
      end
    end
  end

  // TESTS AND NOISE
  logic                    detect;
  logic      [   TD_W-1:0] noise_wide;
  logic      [POWER_W-1:0] noise;
  det_beat_t               beat;

  always_comb begin
    detect = (!thr_item_q.doppler_en || (TD_W'(thr_item_q.power) > thr_td_q))
          && (!thr_item_q.range_en || (TR_W'(thr_item_q.power) > thr_tr_q))
          && (!thr_item_q.peak_en || thr_item_q.peak);

    unique case ({
      thr_item_q.doppler_en, thr_item_q.range_en
    })
      2'b11:   noise_wide = (thr_td_q > TD_W'(thr_tr_q)) ? thr_td_q : TD_W'(thr_tr_q);
      2'b10:   noise_wide = thr_td_q;
      2'b01:   noise_wide = TD_W'(thr_tr_q);
      default: noise_wide = '0;
    endcase
    noise      = ((noise_wide >> POWER_W) != '0) ? {POWER_W{1'b1}} : noise_wide[POWER_W-1:0];

    beat       = '0;
    beat.kind  = thr_item_q.kind;
    beat.frame = thr_item_q.frame;
    beat.slot  = thr_item_q.slot;
    if (thr_item_q.kind == TOKEN_ENTRY) begin
      beat.det.range   = thr_item_q.range;
      beat.det.doppler = thr_item_q.doppler;
      beat.det.power   = thr_item_q.power;
      beat.det.noise   = noise;
    end
  end

  logic      out_push_q;
  det_beat_t out_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_push_q <= 1'b0;
      out_beat_q <= '0;
    end else begin
      out_push_q <= thr_valid_q && ((thr_item_q.kind != TOKEN_ENTRY) || detect);
      if (thr_valid_q) begin
        out_beat_q <= beat;
      end
    end
  end

  assign est_valid_o  = est_valid_q;
  assign prod_valid_o = prod_valid_q;
  assign thr_valid_o  = thr_valid_q;
  assign out_push_o   = out_push_q;
  assign out_beat_o   = out_beat_q;

  // ASSERTIONS
  `SGR_ASSERT_INIT(parts_cover_estimate, HIGH_W > 0 && HIGH_W <= PART_W)
  `SGR_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `SGR_ASSERT(
      no_reserved_mode,
      (in_valid_i && (in_kind_i == TOKEN_ENTRY) && doppler_en_i) |-> (mode_i != cfar_mode_e'(2'd3)))

endmodule
