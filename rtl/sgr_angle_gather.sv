// Snapshot gather of the angle engine: watermark wait, reads, block decoder and snapshot banks.
`include "sgr_assert.svh"

module sgr_angle_gather
  import sgr_pkg::*;
#(
  localparam int unsigned HALF_BEATS  = SNAP_SAMPLES * 4 / (AXI_DATA_W / 8),
  localparam int unsigned SNAP_BEAT_W = $clog2(HALF_BEATS),
  localparam int unsigned SNAP_ADDR_W = SNAP_BEAT_W + 1
) (
  input logic clk_i,
  input logic rst_ni,
  input frame_ctx_t [1:0] ctx_i,
  input logic [1:0][RANGE_W:0] wm_i,
  // TOKENS IN LIST ORDER
  input logic tok_valid_i,
  output logic tok_ready_o,
  /* verilator lint_off UNUSEDSIGNAL */
  input det_beat_t tok_i,  // power, noise and dropped are not needed here
  /* verilator lint_on UNUSEDSIGNAL */
  // READ CLIENT
  output logic rd_req_valid_o,
  input logic rd_req_ready_i,
  output rd_req_t rd_req_o,
  input logic rd_resp_valid_i,
  input rd_resp_t rd_resp_i,
  // SNAPSHOTS TO THE SCATTER
  output logic [1:0] snap_full_o,
  output logic [1:0] snap_slot_o,
  output logic [1:0][DDM_BAND_W-1:0] snap_shift_o,
  input logic snap_release_i,
  input logic snap_rd_en_i,
  input logic [SNAP_ADDR_W-1:0] snap_rd_addr_i,
  output beat_t snap_rd_data_o,
  // BAND DECISIONS TO THE RECORD STAGE
  output logic dec_valid_o,
  input logic dec_ready_i,
  output logic [LOOP_W-1:0] dec_doppler_o,
  output logic dec_ambig_o,
  // FRAME EVENTS
  output logic snap_done_o,
  output logic snap_done_slot_o,
  output logic axi_err_o,
  output logic axi_err_slot_o,
  output logic format_err_o,
  output logic format_err_slot_o
);

  localparam int unsigned SNAP_BYTES = NUM_VCH * 4;
  localparam int unsigned PACKED_BYTES = NUM_VCH * 2;  // compressed snapshot
  localparam int unsigned SNAP_BEATS = SNAP_BYTES / (AXI_DATA_W / 8);
  localparam int unsigned PACKED_BEATS = PACKED_BYTES / (AXI_DATA_W / 8);
  localparam int unsigned ROW_BYTES = NUM_RX * 4;  // one Doppler row of a DDM cell
  localparam int unsigned BANK_ADDR_W = SNAP_ADDR_W - 1;
  localparam int unsigned WORD_SAMPLES = AXI_DATA_W / 32;
  localparam int unsigned BURST_BYTES = MAX_BURST * AXI_DATA_W / 8;
  localparam int unsigned CELL_W = RANGE_W + LOOP_W;
  localparam int unsigned COUNT_W = $clog2(
      HALF_BEATS + MAX_BURST
  ) + 1;  // holds a beat count past the last request

  typedef enum logic [2:0] {
    GATHER_IDLE,
    GATHER_SCALE,
    GATHER_BASE,
    GATHER_WAIT,
    GATHER_ISSUE,
    GATHER_DRAIN
  } gather_state_e;

  // TOKEN INTAKE
  gather_state_e state_q;
  logic slot_q;
  logic compress_q;
  logic ddm_q;
  logic [COUNT_W-1:0] beats_q;
  logic [LOOP_W-1:0] doppler_q;
  logic [RANGE_W-1:0] range_q;
  logic [CELL_W-1:0] cell_q;
  addr_t offset_q;
  addr_t addr_q;
  logic [COUNT_W-1:0] beat_q;  // first beat of the next request
  logic wm_ok_q;
  logic fill_q;  // buffer the next snapshot goes to
  logic release_idx_q;  // buffer the scatter releases next
  logic accept;
  logic req_fire;
  logic last_req;
  logic [COUNT_W-1:0] snap_beats;
  logic [COUNT_W-1:0] beats_left;
  logic drained;

  // PER-BUFFER STATE
  logic [1:0] busy_q;
  logic [1:0] landed_q;  // every beat written
  logic [1:0] full_q;  // decided and ready for the walk
  logic [1:0] buf_slot_q;
  logic [1:0] buf_compress_q;
  logic [1:0][COUNT_W-1:0] buf_beats_q;
  logic [1:0][LOOP_W-1:0] buf_doppler_q;
  logic [1:0][COUNT_W-1:0] arrived_q;
  /* verilator lint_off UNUSEDSIGNAL */
  profile_t tok_prof;  // sizes, compress and DDM fields only
  /* verilator lint_on UNUSEDSIGNAL */

  assign tok_ready_o = (state_q == GATHER_IDLE);
  assign accept = tok_valid_i && tok_ready_o;
  assign req_fire = rd_req_valid_o && rd_req_ready_i;
  assign tok_prof = ctx_i[tok_i.slot].prof;
  assign snap_beats = beats_q;
  assign beats_left = snap_beats - beat_q;
  assign last_req = beats_left <= COUNT_W'(MAX_BURST);
  assign drained = &(~busy_q | landed_q);

  // Beats of one snapshot: M * NUM_RX samples in a DDM frame, half the beats compressed
  function automatic logic [COUNT_W-1:0] snapshot_beats(mimo_e mimo, logic [2:0] bands_log2,
                                                        logic compress);
    logic [31:0] samples;
    samples = (mimo == MIMO_DDM) ? (32'(NUM_RX) << bands_log2) : 32'(NUM_VCH);
    return COUNT_W'(samples >> (compress ? $clog2(2 * WORD_SAMPLES) : $clog2(WORD_SAMPLES)));
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= GATHER_IDLE;
      slot_q <= 1'b0;
      compress_q <= 1'b0;
      ddm_q <= 1'b0;
      beats_q <= '0;
      fill_q <= 1'b0;
      wm_ok_q <= 1'b0;
      beat_q <= '0;
    end else begin
      wm_ok_q <= wm_i[slot_q] > (RANGE_W + 1)'(range_q);
      case (state_q)
        GATHER_IDLE: begin
          if (accept) begin
            slot_q <= tok_i.slot;
            compress_q <= tok_prof.compress;
            ddm_q <= (tok_prof.mimo == MIMO_DDM);
            beats_q <= snapshot_beats(tok_prof.mimo, tok_prof.ddm_bands, tok_prof.compress);
            if (tok_i.kind == TOKEN_ENTRY) begin
              state_q <= GATHER_SCALE;
            end else if (tok_i.kind == TOKEN_END) begin
              state_q <= GATHER_DRAIN;
            end
          end
        end
        GATHER_SCALE: state_q <= GATHER_BASE;
        GATHER_BASE: state_q <= GATHER_WAIT;
        GATHER_WAIT: begin
          if (wm_ok_q && !busy_q[fill_q]) begin
            state_q <= GATHER_ISSUE;
            beat_q  <= '0;
          end
        end
        GATHER_ISSUE: begin
          if (req_fire) begin
            beat_q <= beat_q + COUNT_W'(MAX_BURST);
            if (last_req) begin
              state_q <= GATHER_IDLE;
              fill_q  <= !fill_q;
            end
          end
        end
        GATHER_DRAIN: begin
          if (drained) begin
            state_q <= GATHER_IDLE;
          end
        end
        default: state_q <= GATHER_IDLE;
      endcase
    end
  end

  // ADDRESS OF THE SNAPSHOT
  always_ff @(posedge clk_i) begin
    if (accept) begin
      range_q   <= tok_i.det.range;
      doppler_q <= tok_i.det.doppler;
      if (tok_prof.mimo == MIMO_DDM) begin
        cell_q <= (CELL_W'(tok_i.det.range) << tok_prof.l_log2)
            + (CELL_W'(tok_i.det.doppler) << tok_prof.ddm_bands);
      end else begin
        cell_q <= (CELL_W'(tok_i.det.range) << tok_prof.l_log2) + CELL_W'(tok_i.det.doppler);
      end
    end

    // A DDM cell index counts Doppler rows of NUM_RX samples, a TDM one whole snapshots.
    if (state_q == GATHER_SCALE) begin
      case ({
        ddm_q, compress_q
      })
        2'b00:   offset_q <= AXI_ADDR_W'(cell_q) * AXI_ADDR_W'(SNAP_BYTES);
        2'b01:   offset_q <= AXI_ADDR_W'(cell_q) * AXI_ADDR_W'(PACKED_BYTES);
        2'b10:   offset_q <= AXI_ADDR_W'(cell_q) * AXI_ADDR_W'(ROW_BYTES);
        default: offset_q <= AXI_ADDR_W'(cell_q) * AXI_ADDR_W'(ROW_BYTES / 2);
      endcase
    end
    if (state_q == GATHER_BASE) begin
      addr_q <= ctx_i[slot_q].cube_base + offset_q;
    end else if (req_fire) begin
      addr_q <= addr_q + AXI_ADDR_W'(BURST_BYTES);
    end
  end

  // READ REQUESTS
  assign rd_req_o.addr = addr_q;
  assign rd_req_o.len = last_req ? BURST_LEN_W'(beats_left - COUNT_W'(1)) : BURST_LEN_W'(MAX_BURST - 1);
  assign rd_req_o.dest = DEST_W'({fill_q, beat_q[SNAP_BEAT_W-1:0]});

  assign rd_req_valid_o = (state_q == GATHER_ISSUE);

  // RESPONSES
  // A compressed beat is decoded in the cycle in which a raw beat waits in
  // its register, so both kinds reach the snapshot banks one cycle after R.
  logic resp_dest_buf;
  logic resp_compress;
  logic resp_valid_q;
  logic resp_err_q;
  logic resp_compress_q;
  logic [SNAP_ADDR_W-1:0] resp_addr_q;
  beat_t resp_data_q;
  logic resp_buf;

  assign resp_dest_buf = rd_resp_i.dest[SNAP_ADDR_W-1];
  assign resp_compress = buf_compress_q[resp_dest_buf];
  assign resp_buf = resp_addr_q[SNAP_ADDR_W-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q <= 1'b0;
      resp_err_q <= 1'b0;
      resp_compress_q <= 1'b0;
    end else begin
      resp_valid_q <= rd_resp_valid_i;
      resp_err_q <= rd_resp_valid_i && rd_resp_i.err;
      resp_compress_q <= rd_resp_valid_i && resp_compress;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_resp_valid_i) begin
      resp_addr_q <= rd_resp_i.dest[SNAP_ADDR_W-1:0];
      resp_data_q <= rd_resp_i.data;
    end
  end

  // BLOCK DECODER
  logic decoded_valid;
  cplx_t [BFP_CHANNELS-1:0] decoded;
  logic decoded_format_err;

  sgr_bfp_dec u_decoder (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .valid_i     (rd_resp_valid_i && resp_compress),
    .block_i     (bfp_block_t'(rd_resp_i.data)),
    .valid_o     (decoded_valid),
    .data_o      (decoded),
    .format_err_o(decoded_format_err)
  );

  // BUFFER OWNERSHIP
  logic start_fill;
  logic decided;
  logic decided_buf;

  assign start_fill = (state_q == GATHER_WAIT) && wm_ok_q && !busy_q[fill_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      landed_q <= '0;
      full_q <= '0;
      buf_slot_q <= '0;
      buf_compress_q <= '0;
      buf_beats_q <= '0;
      buf_doppler_q <= '0;
      arrived_q <= '0;
      release_idx_q <= 1'b0;
    end else begin
      for (int unsigned b = 0; b < 2; b++) begin
        if (start_fill && fill_q == 1'(b)) begin
          busy_q[b] <= 1'b1;
          buf_slot_q[b] <= slot_q;
          buf_compress_q[b] <= compress_q;
          buf_beats_q[b] <= beats_q;
          buf_doppler_q[b] <= doppler_q;
          arrived_q[b] <= '0;
        end else if (resp_valid_q && resp_buf == 1'(b)) begin
          arrived_q[b] <= arrived_q[b] + COUNT_W'(1);
          if (arrived_q[b] == buf_beats_q[b] - COUNT_W'(1)) begin
            landed_q[b] <= 1'b1;
          end
        end
        if (decided && decided_buf == 1'(b)) begin
          full_q[b] <= 1'b1;
        end
        if (snap_release_i && release_idx_q == 1'(b)) begin
          busy_q[b]   <= 1'b0;
          landed_q[b] <= 1'b0;
          full_q[b]   <= 1'b0;
        end
      end
      if (snap_release_i) begin
        release_idx_q <= !release_idx_q;
      end
    end
  end

  assign snap_full_o = full_q;
  assign snap_slot_o = buf_slot_q;

  // SNAPSHOT BANKS
  // Bank 0 holds the even 8-sample words of both buffers and bank 1 the odd
  // ones. A decoded beat is two words, one in each bank at the same address,
  // and a raw beat is one word.
  logic [1:0] bank_wr_en;
  logic [1:0][BANK_ADDR_W-1:0] bank_wr_addr;
  beat_t [1:0] bank_wr_data;
  logic [1:0] bank_rd_en;
  logic [BANK_ADDR_W-1:0] bank_rd_addr;
  beat_t [1:0] bank_rd_data;
  logic rd_bank_q;

  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      if (resp_compress_q) begin
        bank_wr_en[k]   = decoded_valid;
        bank_wr_addr[k] = {resp_buf, resp_addr_q[BANK_ADDR_W-2:0]};
        bank_wr_data[k] = decoded[k*WORD_SAMPLES+:WORD_SAMPLES];
      end else begin
        bank_wr_en[k]   = resp_valid_q && (resp_addr_q[0] == 1'(k));
        bank_wr_addr[k] = resp_addr_q[SNAP_ADDR_W-1:1];
        bank_wr_data[k] = resp_data_q;
      end
      bank_rd_en[k] = snap_rd_en_i && (snap_rd_addr_i[0] == 1'(k));
    end
  end

  assign bank_rd_addr = snap_rd_addr_i[SNAP_ADDR_W-1:1];

  for (genvar k = 0; k < 2; k++) begin : g_bank
    sgr_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(2 ** BANK_ADDR_W)
    ) u_snapshot (
      .clk_i    (clk_i),
      .rd_en_i  (bank_rd_en[k]),
      .rd_addr_i(bank_rd_addr),
      .rd_data_o(bank_rd_data[k]),
      .wr_en_i  (bank_wr_en[k]),
      .wr_addr_i(bank_wr_addr[k]),
      .wr_data_i(bank_wr_data[k])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= 1'b0;
    end else if (snap_rd_en_i) begin
      rd_bank_q <= snap_rd_addr_i[0];
    end
  end

  assign snap_rd_data_o = bank_rd_data[rd_bank_q];

  // BAND POWERS AND DECISION
  cplx_t [2*WORD_SAMPLES-1:0] land_data;

  assign land_data = resp_compress_q ? decoded : {{WORD_SAMPLES{32'd0}}, resp_data_q};

  sgr_angle_bands u_bands (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .ctx_i(ctx_i),
    .clear_i(start_fill),
    .clear_buf_i(fill_q),
    .buf_slot_i(buf_slot_q),
    .buf_doppler_i(buf_doppler_q),
    .land_valid_i(resp_valid_q),
    .land_buf_i(resp_buf),
    .land_word_i  (resp_compress_q ? {resp_addr_q[SNAP_BEAT_W-2:0], 1'b0}
                                   : resp_addr_q[SNAP_BEAT_W-1:0]),
    .land_wide_i(resp_compress_q),
    .land_last_i(arrived_q[resp_buf] == buf_beats_q[resp_buf] - COUNT_W'(1)),
    .land_data_i(land_data),
    .decided_o(decided),
    .decided_buf_o(decided_buf),
    .shift_o(snap_shift_o),
    .dec_valid_o(dec_valid_o),
    .dec_ready_i(dec_ready_i),
    .dec_doppler_o(dec_doppler_o),
    .dec_ambig_o(dec_ambig_o)
  );

  // FRAME EVENTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_done_o <= 1'b0;
      snap_done_slot_o <= 1'b0;
      axi_err_o <= 1'b0;
      axi_err_slot_o <= 1'b0;
      format_err_o <= 1'b0;
      format_err_slot_o <= 1'b0;
    end else begin
      snap_done_o <= (state_q == GATHER_DRAIN) && drained;
      snap_done_slot_o <= slot_q;
      axi_err_o <= resp_err_q;
      axi_err_slot_o <= buf_slot_q[resp_buf];
      format_err_o <= decoded_format_err;
      format_err_slot_o <= buf_slot_q[resp_buf];
    end
  end

  // CHECKS
  `SGR_ASSERT_INIT(snapshot_whole_beats, SNAP_BYTES % (AXI_DATA_W / 8) == 0)
  `SGR_ASSERT_INIT(packed_whole_beats, PACKED_BYTES % (AXI_DATA_W / 8) == 0)
  `SGR_ASSERT_INIT(even_words, SNAP_BEATS % 2 == 0 && PACKED_BEATS * 2 == SNAP_BEATS)
  `SGR_ASSERT_INIT(packed_one_burst, PACKED_BEATS <= MAX_BURST)
  `SGR_ASSERT_INIT(dest_fits, SNAP_ADDR_W <= DEST_W)
  `SGR_ASSERT_KNOWN(req_valid_known, rd_req_valid_o)
  `SGR_ASSERT_KNOWN(resp_valid_known, rd_resp_valid_i)
  `SGR_ASSERT(req_held, rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(rd_req_o))
  `SGR_ASSERT(req_after_watermark, rd_req_valid_o |-> wm_i[slot_q] > (RANGE_W + 1)'(range_q))
  `SGR_ASSERT(resp_into_filling,
              rd_resp_valid_i |-> busy_q[resp_dest_buf] && !full_q[resp_dest_buf])
  `SGR_ASSERT(
      resp_beat_legal,
      rd_resp_valid_i |-> COUNT_W'(rd_resp_i.dest[SNAP_BEAT_W-1:0]) < buf_beats_q[resp_dest_buf])
  `SGR_ASSERT(decoded_in_step, decoded_valid == (resp_valid_q && resp_compress_q))
  `SGR_ASSERT(format_err_of_compressed, format_err_o |-> $past(resp_compress_q))
  `SGR_ASSERT(request_kind_of_buffer, rd_req_valid_o |-> compress_q == buf_compress_q[fill_q])
  `SGR_ASSERT(release_of_full, snap_release_i |-> full_q[release_idx_q])
  `SGR_ASSERT(decided_of_landed, decided |-> landed_q[decided_buf] && !full_q[decided_buf])
  `SGR_ASSERT(snapshot_fits_half,
              rd_req_valid_o |-> 32'(beats_q) <= (compress_q ? HALF_BEATS / 2 : HALF_BEATS))
  `SGR_ASSERT(read_of_full, snap_rd_en_i |-> full_q[snap_rd_addr_i[SNAP_ADDR_W-1]])

endmodule
