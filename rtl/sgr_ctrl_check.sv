// Validity of the committed profile and of the DRAM regions.
module sgr_ctrl_check
  import sgr_pkg::*;
(
  input  logic            clk_i,
  input  logic            rst_ni,
  input  profile_t        profile_i,     // committed profile
  input  addr_t    [ 1:0] cube_base_i,
  input  logic     [31:0] cube_size_i,
  input  addr_t    [ 1:0] power_base_i,
  input  logic     [31:0] power_size_i,
  input  addr_t           ring_base_i,
  input  logic     [31:0] ring_size_i,
  output logic            valid_next_o,  // valid_o of the next cycle while ENABLE is set
  output logic            valid_o        // profile and regions of two cycles back
);

  `include "sgr_assert.svh"

  localparam int unsigned RANGE_MAX_LOG2 = $clog2(RANGE_MAX);
  localparam int unsigned RING_MIN = 32 + 2 * LIST_DEPTH * 16;
  localparam int unsigned NUM_REGIONS = 5;
  localparam int unsigned SPAN_W = 48;
  localparam int unsigned END_W = AXI_ADDR_W + 1;
  localparam logic [END_W-1:0] SPACE_END = END_W'(1) << AXI_ADDR_W;

  // PROFILE RULES
  // An empty-band mask of M bits that equals one of its nonzero rotations
  // leaves the band offset ambiguous.
  function automatic logic rotation_free(logic [DDM_BANDS_MAX-1:0] empty, logic [2:0] bands_log2);
    logic [4:2] free;
    for (int m_log2 = 2; m_log2 <= 4; m_log2++) begin
      free[m_log2] = 1'b1;
      for (int q = 1; q < (1 << m_log2); q++) begin
        logic same;
        same = 1'b1;
        for (int b = 0; b < (1 << m_log2); b++) begin
          same = same && (empty[(b+q)%(1<<m_log2)] == empty[b]);
        end
        free[m_log2] = free[m_log2] && !same;
      end
    end
    unique case (bands_log2)
      3'd2:    return free[2];
      3'd3:    return free[3];
      3'd4:    return free[4];
      default: return 1'b0;
    endcase
  endfunction

  // DDM band plan
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic ddm_legal(profile_t prof);
    logic [DDM_BANDS_MAX-1:0][NUM_TX-1:0] users;
    logic [DDM_BANDS_MAX-1:0]             used;
    logic [DDM_BANDS_MAX-1:0]             below_m;
    logic [DDM_BANDS_MAX-1:0]             empty;
    logic                                 bands_ok;
    logic                                 fold_ok;
    logic                                 distinct;
    logic                                 asymmetric;

    for (int b = 0; b < DDM_BANDS_MAX; b++) begin
      for (int k = 0; k < NUM_TX; k++) begin
        users[b][k] = prof.tx_enable[k] && (prof.tx_band[k] == DDM_BAND_W'(b));
      end
      used[b] = |users[b];
    end

    distinct = 1'b1;
    for (int b = 0; b < DDM_BANDS_MAX; b++) begin
      distinct = distinct && ((users[b] & (users[b] - 1'b1)) == '0);
    end

    unique case (prof.ddm_bands)
      3'd2:    below_m = DDM_BANDS_MAX'(16'h000F);
      3'd3:    below_m = DDM_BANDS_MAX'(16'h00FF);
      3'd4:    below_m = DDM_BANDS_MAX'(16'hFFFF);
      default: below_m = '0;
    endcase
    empty = ddm_empty_bands(prof.ddm_bands, prof.tx_enable, prof.tx_band);
    asymmetric = rotation_free(empty, prof.ddm_bands);

    bands_ok = (prof.ddm_bands >= 3'd2) && (prof.ddm_bands <= 3'd4);
    fold_ok = 5'(prof.l_log2) >= 5'(prof.ddm_bands) + 5'd3;
    return bands_ok && fold_ok && distinct && ((used & ~below_m) == '0) && (empty != '0)
        && asymmetric;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Only the size, CFAR window and DDM fields take part in the check.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic profile_legal(profile_t prof);
    logic        ddm;
    logic [16:0] range_size;
    logic [16:0] loops;
    logic [16:0] doppler_cells;
    logic [ 7:0] doppler_window;
    logic [ 7:0] range_window;
    logic        sizes_ok;
    logic        doppler_ok;
    logic        range_ok;
    logic        order_ok;
    logic        band_plan_ok;

    ddm = prof.mimo == MIMO_DDM;
    range_size = 17'd1 << prof.n_log2;
    loops = 17'd1 << prof.l_log2;
    doppler_cells = ddm ? loops >> prof.ddm_bands : loops;
    doppler_window = 8'd2 * (8'(prof.cfar_gd) + 8'(prof.cfar_td)) + 8'd1;
    range_window = 8'd2 * (8'(prof.cfar_gr) + 8'(prof.cfar_tr)) + 8'd1;

    sizes_ok = (prof.n_log2 >= 4'd7) && (prof.n_log2 <= 4'(RANGE_MAX_LOG2))
            && (prof.l_log2 >= 4'd5) && (prof.l_log2 <= 4'd8);
    doppler_ok = (prof.cfar_td >= 5'd1) && (prof.cfar_td <= 5'd16) && (prof.cfar_gd <= 3'd4)
              && (17'(doppler_window) <= doppler_cells);
    range_ok = (prof.cfar_gr <= 3'd4) && (prof.cfar_tr <= 5'd16)
            && (17'(range_window) <= range_size);
    // Ordered-statistic rank within the training cells of both sides
    order_ok = !prof.cfar_range_en || ((prof.cfar_tr >= 5'd1) && (prof.cfar_os_k >= 6'd1)
                                       && (7'(prof.cfar_os_k) <= 7'd2 * 7'(prof.cfar_tr)));
    band_plan_ok = ddm_legal(prof);
    return sizes_ok && doppler_ok && range_ok && order_ok && (prof.cfar_mode != 2'd3)
        && (!ddm || band_plan_ok);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Cube and power spans in bytes for a profile. A DDM cube holds L chirps
  // of NUM_RX samples per bin, and its power map F = L / M cells per bin.
  function automatic logic profile_fits(logic [NLOG2_W-1:0] n_log2, logic [NLOG2_W-1:0] l_log2,
                                        logic compress, logic ddm, logic [2:0] bands_log2,
                                        logic [31:0] cube_size, logic [31:0] power_size);
    logic [       4:0] size_log2;
    logic [       4:0] power_log2;
    logic [SPAN_W-1:0] row_bytes;
    logic [SPAN_W-1:0] cube_span;
    logic [SPAN_W-1:0] power_span;

    size_log2  = 5'(n_log2) + 5'(l_log2);
    power_log2 = ddm ? size_log2 - 5'(bands_log2) : size_log2;
    row_bytes  = ddm ? SPAN_W'(NUM_RX * 4) : SPAN_W'(NUM_VCH * 4);
    cube_span  = (row_bytes >> compress) << size_log2;
    power_span = SPAN_W'(4) << power_log2;
    return (cube_span <= SPAN_W'(cube_size)) && (power_span <= SPAN_W'(power_size));
  endfunction

  // PROFILE CHECKS
  // The profile and both sizes are checked in one cycle and the verdict is
  // delayed by a second register, so it matches the region checks of the
  // same cycle.
  logic legal_next_q;
  logic fits_next_q;
  logic legal_q;
  logic fits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      legal_next_q <= 1'b0;
      fits_next_q  <= 1'b0;
      legal_q      <= 1'b0;
      fits_q       <= 1'b0;
    end else begin
      legal_next_q <= profile_legal(profile_i);
      fits_next_q <= profile_fits(
          profile_i.n_log2,
          profile_i.l_log2,
          profile_i.compress,
          profile_i.mimo == MIMO_DDM,
          profile_i.ddm_bands,
          cube_size_i,
          power_size_i
      );
      legal_q <= legal_next_q;
      fits_q <= fits_next_q;
    end
  end

  // REGION CHECKS
  // Two pipeline stages, so the result trails a region write by two cycles.
  // The second stage compares bases and ends registered in the same cycle, so
  // a write lands in the check whole and never pairs a new base with an old end.
  // Region registers change only while CTRL.ENABLE is 0, and the APB write
  // that sets ENABLE again lands no earlier than two cycles later.
  addr_t [NUM_REGIONS-1:0]            base;
  logic  [NUM_REGIONS-1:0][     31:0] size;
  addr_t [NUM_REGIONS-1:0]            base_q;
  logic  [NUM_REGIONS-1:0][END_W-1:0] end_q;
  logic                               aligned;
  logic                               aligned_q;
  logic                               regions_ok_q;
  logic                               regions_ok;

  assign base = {ring_base_i, power_base_i[1], power_base_i[0], cube_base_i[1], cube_base_i[0]};
  assign size = {ring_size_i, power_size_i, power_size_i, cube_size_i, cube_size_i};

  always_comb begin
    aligned = (cube_size_i[11:0] == '0) && (power_size_i[11:0] == '0)
           && (ring_size_i[4:0] == '0) && (ring_size_i >= 32'(RING_MIN));
    for (int k = 0; k < NUM_REGIONS; k++) begin
      aligned = aligned && (base[k][11:0] == '0);
    end
  end

  always_comb begin
    regions_ok = aligned_q;
    for (int k = 0; k < NUM_REGIONS; k++) begin
      regions_ok = regions_ok && (end_q[k] <= SPACE_END);
      for (int j = k + 1; j < NUM_REGIONS; j++) begin
        regions_ok = regions_ok
                  && !((END_W'(base_q[k]) < end_q[j]) && (END_W'(base_q[j]) < end_q[k]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q       <= '0;
      end_q        <= '0;
      aligned_q    <= 1'b0;
      regions_ok_q <= 1'b0;
    end else begin
      for (int k = 0; k < NUM_REGIONS; k++) begin
        end_q[k] <= END_W'(base[k]) + END_W'(size[k]);
      end
      base_q       <= base;
      aligned_q    <= aligned;
      regions_ok_q <= regions_ok;
    end
  end

  // The early verdict takes the region checks one cycle older. Region
  // registers are not written in the cycle before ENABLE is seen set, so the
  // two agree whenever ENABLE is set.
  assign valid_next_o = legal_next_q && fits_next_q && regions_ok_q;
  assign valid_o      = legal_q && fits_q && regions_ok_q;

  // ASSERTIONS
  `SGR_ASSERT_KNOWN(valid_known, valid_o)
  `SGR_ASSERT_INIT(ring_min_fits, RING_MIN < 32'hFFFF_FFFF)

endmodule
