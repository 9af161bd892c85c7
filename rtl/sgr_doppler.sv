// Doppler engine with three rotating plane buffers and channel-summed power.
module sgr_doppler
  import sgr_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  frame_ctx_t  [       1:0] ctx_i,
  // FRAME FROM THE SEQUENCER
  input  logic                     frame_valid_i,
  output logic                     frame_ready_o,
  input  logic                     frame_slot_i,
  // MEMORY PORT READ CLIENT
  output logic                     rd_req_valid_o,
  input  logic                     rd_req_ready_i,
  output rd_req_t                  rd_req_o,
  input  logic                     rd_resp_valid_i,
  input  rd_resp_t                 rd_resp_i,
  // MEMORY PORT WRITE CLIENT
  output logic                     wr_req_valid_o,
  input  logic                     wr_req_ready_i,
  output wr_req_t                  wr_req_o,
  output beat_t                    wr_data_o,
  output strb_t                    wr_strb_o,
  input  logic                     wr_data_pop_i,
  input  logic                     wr_done_i,
  input  logic                     wr_err_i,
  // DOPPLER WINDOW TABLE
  output logic                     dwin_rd_en_o,
  output logic                     dwin_bank_o,
  output logic        [LOOP_W-1:0] dwin_addr_o,
  input  logic        [      15:0] dwin_data_i,
  // POWER CELLS TO CFAR
  output logic                     pow_valid_o,
  input  logic                     pow_ready_i,
  output power_beat_t              pow_o,
  // WATERMARK
  output logic                     wm_valid_o,
  output logic                     wm_slot_o,
  output logic        [ RANGE_W:0] wm_count_o,
  // FRAME ERRORS
  output logic                     err_valid_o,
  output logic                     err_slot_o,
  output err_flags_t               err_flags_o,
  // PLANE BUFFER ECC
  input  ecc_inject_t              ecc_inject_i,
  output ecc_event_t               ecc_event_o
);

  `include "sgr_assert.svh"

  localparam int unsigned NUM_BUFS = 3;
  localparam int unsigned BUF_W = $clog2(NUM_BUFS);
  localparam int unsigned ROW_BEATS = NUM_VCH / 8;
  localparam int unsigned BUF_BEATS = LOOPS_MAX * ROW_BEATS;
  localparam int unsigned BEAT_W = $clog2(BUF_BEATS);
  localparam int unsigned COUNT_W = BEAT_W + 1;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned WORD_W = AXI_DATA_W / 2;
  localparam int unsigned LANES = 4;
  localparam int unsigned NUM_BANKS = 6;
  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned BANK_WORDS = LOOPS_MAX * NUM_RX / 2;
  localparam int unsigned WORD_AW = $clog2(BANK_WORDS);

  typedef enum logic [2:0] {
    BUF_FREE,
    BUF_FILL,
    BUF_READY,
    BUF_COMPUTE,
    BUF_OUT,
    BUF_WB
  } buf_state_e;

  typedef struct packed {
    logic               slot;
    logic               first;       // plane 0 of its frame
    logic               ddm;         // an 8-plane run of a Doppler-division frame
    logic               compress;
    logic [RANGE_W-1:0] range;
    addr_t              plane_addr;
    addr_t              row_addr;
  } plane_desc_t;

  function automatic logic [COUNT_W-1:0] job_beats(logic ddm, logic [NLOG2_W-1:0] l_log2,
                                                   logic compress);
    if (ddm) begin
      return (COUNT_W'(NUM_RX * DDM_RUN_PLANES / 8) << l_log2) >> compress;
    end
    return (COUNT_W'(ROW_BEATS) << l_log2) >> compress;
  endfunction

  function automatic logic [BUF_W-1:0] next_buf(logic [BUF_W-1:0] index);
    return (index == BUF_W'(NUM_BUFS - 1)) ? '0 : index + 1'b1;
  endfunction

  buf_state_e  [NUM_BUFS-1:0] buf_state_q;
  plane_desc_t [NUM_BUFS-1:0] desc_q;

  // FRAME INTAKE
  logic                       running_q;  // keeps frame_ready_o low in reset
  logic                       frame_active_q;
  logic                       frame_slot_q;
  logic        [   RANGE_W:0] next_range_q;
  addr_t                      plane_addr_q;
  addr_t                      row_addr_q;
  logic        [ NLOG2_W-1:0] frame_l_log2;
  logic                       frame_compress;
  logic                       frame_ddm;
  logic        [ NLOG2_W-1:0] frame_row_log2;
  logic        [ COUNT_W-1:0] frame_beats;
  logic        [   RANGE_W:0] frame_planes;
  logic        [   RANGE_W:0] frame_step;
  logic                       frame_fire;

  // A compressed plane has one block beat for every two raw beats. A DDM job
  // is a run of eight planes of L * NUM_RX samples, and its power rows have
  // F = L / M cells.
  assign frame_l_log2 = ctx_i[frame_slot_q].prof.l_log2;
  assign frame_compress = ctx_i[frame_slot_q].prof.compress;
  assign frame_ddm = (ctx_i[frame_slot_q].prof.mimo == MIMO_DDM);
  assign frame_row_log2 = frame_ddm ?
      frame_l_log2 - NLOG2_W'(ctx_i[frame_slot_q].prof.ddm_bands) : frame_l_log2;
  assign frame_beats = job_beats(frame_ddm, frame_l_log2, frame_compress);
  assign frame_planes = (RANGE_W + 1)'(1) << ctx_i[frame_slot_q].prof.n_log2;
  assign frame_step = frame_ddm ? (RANGE_W + 1)'(DDM_RUN_PLANES) : (RANGE_W + 1)'(1);
  assign frame_ready_o = running_q && !frame_active_q;
  assign frame_fire = frame_valid_i && frame_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // FILL ALLOCATION
  logic [BUF_W-1:0] fill_ptr_q;
  logic             fill_pair_q;  // second plane of a compressed pair is next
  logic             next_free;
  logic             fill_room;
  logic             fill_job_valid;
  logic             fill_job_ready;
  logic             fill_fire;
  logic             fill_last;

  // A compressed TDM plane is half a raw one, so its read latency weighs
  // twice as much. Its fill therefore starts only when the next buffer is free
  // as well, and the two planes are read back to back behind one latency. The
  // next buffer is the oldest in the rotation and frees without the fill, so
  // the wait cannot deadlock. N is even, so every plane has its pair. A DDM
  // run is long enough to stand alone.
  assign next_free = (buf_state_q[next_buf(fill_ptr_q)] == BUF_FREE);
  assign fill_room = !frame_compress || frame_ddm || fill_pair_q || next_free;
  assign fill_job_valid = frame_active_q && (buf_state_q[fill_ptr_q] == BUF_FREE) && fill_room;
  assign fill_fire = fill_job_valid && fill_job_ready;
  assign fill_last = (next_range_q == frame_planes - frame_step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_active_q <= 1'b0;
      frame_slot_q   <= 1'b0;
      next_range_q   <= '0;
      plane_addr_q   <= '0;
      row_addr_q     <= '0;
      fill_ptr_q     <= '0;
      fill_pair_q    <= 1'b0;
    end else if (frame_fire) begin
      frame_active_q <= 1'b1;
      frame_slot_q   <= frame_slot_i;
      next_range_q   <= '0;
      plane_addr_q   <= ctx_i[frame_slot_i].cube_base;
      row_addr_q     <= ctx_i[frame_slot_i].power_base;
    end else if (fill_fire) begin
      next_range_q <= next_range_q + frame_step;
      plane_addr_q <= plane_addr_q + addr_t'(frame_beats) * addr_t'(BEAT_BYTES);
      row_addr_q   <= row_addr_q + ((addr_t'(4) * addr_t'(frame_step)) << frame_row_log2);
      fill_ptr_q   <= next_buf(fill_ptr_q);
      fill_pair_q  <= frame_compress && !frame_ddm && !fill_pair_q;
      if (fill_last) begin
        frame_active_q <= 1'b0;
      end
    end
  end

  // PLANE FILL
  logic                     fill_wr_en;
  logic  [       BUF_W-1:0] fill_wr_buf;
  logic  [             1:0] fill_wr_pair;
  logic  [     WORD_AW-1:0] fill_wr_addr;
  cplx_t [BFP_CHANNELS-1:0] fill_wr_data;
  logic  [    NUM_BUFS-1:0] fill_done;
  logic                     fill_wr_block;
  logic  [     WORD_AW-1:0] fill_wr_next_addr;
  logic                     fill_err;
  logic                     fill_format_err;
  logic  [       BUF_W-1:0] fill_err_buf;

  sgr_doppler_fill #(
    .NUM_BUFS(NUM_BUFS),
    .BEAT_W  (BEAT_W),
    .WORD_AW (WORD_AW)
  ) u_fill (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .job_valid_i       (fill_job_valid),
    .job_ready_o       (fill_job_ready),
    .job_buf_i         (fill_ptr_q),
    .job_addr_i        (plane_addr_q),
    .job_beats_i       (frame_beats),
    .job_compress_i    (frame_compress),
    .rd_req_valid_o    (rd_req_valid_o),
    .rd_req_ready_i    (rd_req_ready_i),
    .rd_req_o          (rd_req_o),
    .rd_resp_valid_i   (rd_resp_valid_i),
    .rd_resp_i         (rd_resp_i),
    .buf_wr_en_o       (fill_wr_en),
    .buf_wr_buf_o      (fill_wr_buf),
    .buf_wr_pair_o     (fill_wr_pair),
    .buf_wr_addr_o     (fill_wr_addr),
    .buf_wr_block_o    (fill_wr_block),
    .buf_wr_next_addr_o(fill_wr_next_addr),
    .buf_wr_data_o     (fill_wr_data),
    .done_o            (fill_done),
    .err_o             (fill_err),
    .format_err_o      (fill_format_err),
    .err_buf_o         (fill_err_buf)
  );

  // COMPUTE
  // The first plane of a frame waits for the lanes to empty, because the
  // lanes take their size and scaling from the plane that enters them.
  logic  [   BUF_W-1:0] cmp_ptr_q;
  logic  [         2:0] cmp_plane_q;  // plane of the run at the compute pointer
  logic                 cmp_ddm;
  logic                 cmp_final;
  logic                 cmp_take;  // the buffer enters compute
  logic  [         2:0] cmp_bands;
  logic  [ NLOG2_W-1:0] cmp_row_log2;
  logic                 half_ptr_q;
  logic  [         1:0] half_free;
  logic                 cmp_idle;
  logic                 cmp_job_valid;
  logic                 cmp_job_ready;
  logic                 cmp_fire;
  logic                 cmp_slot;
  logic                 cmp_first;

  logic                 cmp_rd_en;
  logic  [   BUF_W-1:0] cmp_rd_buf;
  logic  [  BANK_W-1:0] cmp_rd_bank;
  logic  [ WORD_AW-1:0] cmp_rd_addr;
  logic  [  WORD_W-1:0] cmp_rd_data;
  logic                 cmp_wr_en;
  logic  [   BUF_W-1:0] cmp_wr_buf;
  logic  [  BANK_W-1:0] cmp_wr_bank;
  logic  [ WORD_AW-1:0] cmp_wr_addr;
  logic  [  WORD_W-1:0] cmp_wr_data;
  logic                 cmp_wr2_en;
  logic  [   BUF_W-1:0] cmp_wr2_buf;
  logic  [  BANK_W-1:0] cmp_wr2_bank;
  logic  [ WORD_AW-1:0] cmp_wr2_addr;
  logic  [  WORD_W-1:0] cmp_wr2_data;
  logic                 res_valid;
  cplx_t [   LANES-1:0] res_data;
  logic  [  LOOP_W-1:0] res_bin;
  logic                 res_first;
  logic                 res_last;
  logic                 res_half;
  logic                 cmp_done;
  logic  [   BUF_W-1:0] cmp_done_buf;
  logic  [NUM_BUFS-1:0] cmp_ovf;

  // The planes of a DDM run are computed in turn, each as its own job with
  // its own power row, and the buffer leaves compute after the eighth.
  assign cmp_slot = desc_q[cmp_ptr_q].slot;
  assign cmp_first = desc_q[cmp_ptr_q].first && (cmp_plane_q == '0);
  assign cmp_ddm = desc_q[cmp_ptr_q].ddm;
  assign cmp_final = !cmp_ddm || (cmp_plane_q == 3'(DDM_RUN_PLANES - 1));
  assign cmp_bands = ctx_i[cmp_slot].prof.ddm_bands;
  assign cmp_row_log2 = cmp_ddm ? ctx_i[cmp_slot].prof.l_log2 - NLOG2_W'(cmp_bands) :
      ctx_i[cmp_slot].prof.l_log2;
  assign cmp_job_valid = ((cmp_plane_q == '0) ? (buf_state_q[cmp_ptr_q] == BUF_READY) :
      (buf_state_q[cmp_ptr_q] == BUF_COMPUTE)) && half_free[half_ptr_q] &&
      (!cmp_first || cmp_idle);
  assign cmp_fire = cmp_job_valid && cmp_job_ready;
  assign cmp_take = cmp_fire && (cmp_plane_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_ptr_q   <= '0;
      cmp_plane_q <= '0;
      half_ptr_q  <= 1'b0;
    end else if (cmp_fire) begin
      half_ptr_q <= !half_ptr_q;
      if (cmp_final) begin
        cmp_ptr_q   <= next_buf(cmp_ptr_q);
        cmp_plane_q <= '0;
      end else begin
        cmp_plane_q <= cmp_plane_q + 1'b1;
      end
    end
  end

  sgr_doppler_compute #(
    .NUM_BUFS(NUM_BUFS)
  ) u_compute (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .job_valid_i    (cmp_job_valid),
    .job_ready_o    (cmp_job_ready),
    .job_buf_i      (cmp_ptr_q),
    .job_half_i     (half_ptr_q),
    .job_l_log2_i   (ctx_i[cmp_slot].prof.l_log2),
    .job_scale_i    (ctx_i[cmp_slot].prof.doppler_scale),
    .job_dwin_bank_i(ctx_i[cmp_slot].prof.dwin_bank),
    .job_tdm_en_i   (ctx_i[cmp_slot].prof.tdm_en),
    .job_tdm_step_i (ctx_i[cmp_slot].prof.tdm_step),
    .job_ddm_i      (cmp_ddm),
    .job_bands_i    (cmp_bands),
    .job_plane_i    (cmp_plane_q),
    .job_final_i    (cmp_final),
    .idle_o         (cmp_idle),
    .rd_en_o        (cmp_rd_en),
    .rd_buf_o       (cmp_rd_buf),
    .rd_bank_o      (cmp_rd_bank),
    .rd_addr_o      (cmp_rd_addr),
    .rd_data_i      (cmp_rd_data),
    .wr_en_o        (cmp_wr_en),
    .wr_buf_o       (cmp_wr_buf),
    .wr_bank_o      (cmp_wr_bank),
    .wr_addr_o      (cmp_wr_addr),
    .wr_data_o      (cmp_wr_data),
    .wr2_en_o       (cmp_wr2_en),
    .wr2_buf_o      (cmp_wr2_buf),
    .wr2_bank_o     (cmp_wr2_bank),
    .wr2_addr_o     (cmp_wr2_addr),
    .wr2_data_o     (cmp_wr2_data),
    .dwin_rd_en_o   (dwin_rd_en_o),
    .dwin_bank_o    (dwin_bank_o),
    .dwin_addr_o    (dwin_addr_o),
    .dwin_data_i    (dwin_data_i),
    .res_valid_o    (res_valid),
    .res_data_o     (res_data),
    .res_bin_o      (res_bin),
    .res_first_o    (res_first),
    .res_last_o     (res_last),
    .res_half_o     (res_half),
    .done_o         (cmp_done),
    .done_buf_o     (cmp_done_buf),
    .ovf_o          (cmp_ovf)
  );

  // POWER ROWS
  logic                    pow_burst_valid;
  logic                    pow_burst_ready;
  addr_t                   pow_burst_addr;
  logic  [BURST_LEN_W-1:0] pow_burst_len;
  logic                    pow_burst_slot;
  logic                    pow_burst_last;
  logic                    pow_beat_valid;
  logic                    pow_beat_ready;
  beat_t                   pow_beat;

  sgr_doppler_power u_power (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ctx_i        (ctx_i),
    .start_i      (cmp_fire),
    .start_half_i (half_ptr_q),
    .start_slot_i (cmp_slot),
    .start_range_i(desc_q[cmp_ptr_q].range + RANGE_W'(cmp_plane_q)),
    .start_addr_i (desc_q[cmp_ptr_q].row_addr + (addr_t'(4 * cmp_plane_q) << cmp_row_log2)),
    .half_free_o  (half_free),
    .res_valid_i  (res_valid),
    .res_data_i   (res_data),
    .res_bin_i    (res_bin),
    .res_first_i  (res_first),
    .res_last_i   (res_last),
    .res_half_i   (res_half),
    .burst_valid_o(pow_burst_valid),
    .burst_ready_i(pow_burst_ready),
    .burst_addr_o (pow_burst_addr),
    .burst_len_o  (pow_burst_len),
    .burst_slot_o (pow_burst_slot),
    .burst_last_o (pow_burst_last),
    .beat_valid_o (pow_beat_valid),
    .beat_ready_i (pow_beat_ready),
    .beat_o       (pow_beat),
    .pow_valid_o  (pow_valid_o),
    .pow_ready_i  (pow_ready_i),
    .pow_o        (pow_o)
  );

  // WRITE-BACK
  logic  [       BUF_W-1:0] wb_ptr_q;
  logic                     wb_job_valid;
  logic                     wb_job_ready;
  logic                     wb_fire;
  logic                     wb_released;
  logic  [       BUF_W-1:0] wb_released_buf;
  logic                     wb_rd_en;
  logic  [       BUF_W-1:0] wb_rd_buf;
  logic  [             1:0] wb_rd_pair;
  logic  [     WORD_AW-1:0] wb_rd_addr;
  logic                     wb_rd_block;
  logic  [     WORD_AW-1:0] wb_rd_next_addr;
  cplx_t [BFP_CHANNELS-1:0] wb_rd_data;
  logic                     done_slot;
  logic                     done_plane;
  logic                     done_row;
  logic                     done_err;
  logic                     wb_clip;
  logic                     wb_clip_slot;
  logic                     wb_compress;

  assign wb_job_valid = (buf_state_q[wb_ptr_q] == BUF_OUT);
  assign wb_compress  = desc_q[wb_ptr_q].compress;
  assign wb_fire      = wb_job_valid && wb_job_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_ptr_q <= '0;
    end else if (wb_fire) begin
      wb_ptr_q <= next_buf(wb_ptr_q);
    end
  end

  sgr_doppler_writer #(
    .NUM_BUFS (NUM_BUFS),
    .BUF_BEATS(BUF_BEATS)
  ) u_writer (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .job_valid_i(wb_job_valid),
    .job_ready_o(wb_job_ready),
    .job_buf_i(wb_ptr_q),
    .job_addr_i(desc_q[wb_ptr_q].plane_addr),
    .job_beats_i(job_beats(
        desc_q[wb_ptr_q].ddm, ctx_i[desc_q[wb_ptr_q].slot].prof.l_log2, wb_compress
    )),
    .job_slot_i(desc_q[wb_ptr_q].slot),
    .job_compress_i(wb_compress),
    .released_o(wb_released),
    .released_buf_o(wb_released_buf),
    .rd_en_o(wb_rd_en),
    .rd_buf_o(wb_rd_buf),
    .rd_pair_o(wb_rd_pair),
    .rd_addr_o(wb_rd_addr),
    .rd_block_o(wb_rd_block),
    .rd_next_addr_o(wb_rd_next_addr),
    .rd_data_i(wb_rd_data),
    .pow_burst_valid_i(pow_burst_valid),
    .pow_burst_ready_o(pow_burst_ready),
    .pow_burst_addr_i(pow_burst_addr),
    .pow_burst_len_i(pow_burst_len),
    .pow_burst_slot_i(pow_burst_slot),
    .pow_burst_last_i(pow_burst_last),
    .pow_beat_valid_i(pow_beat_valid),
    .pow_beat_ready_o(pow_beat_ready),
    .pow_beat_i(pow_beat),
    .wr_req_valid_o(wr_req_valid_o),
    .wr_req_ready_i(wr_req_ready_i),
    .wr_req_o(wr_req_o),
    .wr_data_o(wr_data_o),
    .wr_strb_o(wr_strb_o),
    .wr_data_pop_i(wr_data_pop_i),
    .wr_done_i(wr_done_i),
    .wr_err_i(wr_err_i),
    .done_slot_o(done_slot),
    .done_plane_o(done_plane),
    .done_row_o(done_row),
    .done_err_o(done_err),
    .clip_o(wb_clip),
    .clip_slot_o(wb_clip_slot)
  );

  // PLANE BUFFERS
  logic [NUM_BUFS-1:0] ecc_double;

  sgr_doppler_planes #(
    .NUM_BUFS  (NUM_BUFS),
    .BANK_WORDS(BANK_WORDS)
  ) u_planes (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .fill_wr_en_i       (fill_wr_en),
    .fill_wr_buf_i      (fill_wr_buf),
    .fill_wr_pair_i     (fill_wr_pair),
    .fill_wr_addr_i     (fill_wr_addr),
    .fill_wr_block_i    (fill_wr_block),
    .fill_wr_next_addr_i(fill_wr_next_addr),
    .fill_wr_data_i     (fill_wr_data),
    .cmp_rd_en_i        (cmp_rd_en),
    .cmp_rd_buf_i       (cmp_rd_buf),
    .cmp_rd_bank_i      (cmp_rd_bank),
    .cmp_rd_addr_i      (cmp_rd_addr),
    .cmp_rd_data_o      (cmp_rd_data),
    .cmp_wr_en_i        (cmp_wr_en),
    .cmp_wr_buf_i       (cmp_wr_buf),
    .cmp_wr_bank_i      (cmp_wr_bank),
    .cmp_wr_addr_i      (cmp_wr_addr),
    .cmp_wr_data_i      (cmp_wr_data),
    .cmp_wr2_en_i       (cmp_wr2_en),
    .cmp_wr2_buf_i      (cmp_wr2_buf),
    .cmp_wr2_bank_i     (cmp_wr2_bank),
    .cmp_wr2_addr_i     (cmp_wr2_addr),
    .cmp_wr2_data_i     (cmp_wr2_data),
    .wb_rd_en_i         (wb_rd_en),
    .wb_rd_buf_i        (wb_rd_buf),
    .wb_rd_pair_i       (wb_rd_pair),
    .wb_rd_addr_i       (wb_rd_addr),
    .wb_rd_block_i      (wb_rd_block),
    .wb_rd_next_addr_i  (wb_rd_next_addr),
    .wb_rd_data_o       (wb_rd_data),
    .ecc_inject_i       (ecc_inject_i),
    .ecc_event_o        (ecc_event_o),
    .ecc_double_o       (ecc_double)
  );

  // BUFFER ROTATION
  for (genvar b = 0; b < NUM_BUFS; b++) begin : g_buf
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        buf_state_q[b] <= BUF_FREE;
      end else if (fill_fire && (fill_ptr_q == BUF_W'(b))) begin
        buf_state_q[b] <= BUF_FILL;
      end else if (fill_done[b]) begin
        buf_state_q[b] <= BUF_READY;
      end else if (cmp_take && (cmp_ptr_q == BUF_W'(b))) begin
        buf_state_q[b] <= BUF_COMPUTE;
      end else if (cmp_done && (cmp_done_buf == BUF_W'(b))) begin
        buf_state_q[b] <= BUF_OUT;
      end else if (wb_fire && (wb_ptr_q == BUF_W'(b))) begin
        buf_state_q[b] <= BUF_WB;
      end else if (wb_released && (wb_released_buf == BUF_W'(b))) begin
        buf_state_q[b] <= BUF_FREE;
      end
    end

    always_ff @(posedge clk_i) begin
      if (fill_fire && (fill_ptr_q == BUF_W'(b))) begin
        desc_q[b].slot       <= frame_slot_q;
        desc_q[b].first      <= (next_range_q == '0);
        desc_q[b].ddm        <= frame_ddm;
        desc_q[b].compress   <= frame_compress;
        desc_q[b].range      <= RANGE_W'(next_range_q);
        desc_q[b].plane_addr <= plane_addr_q;
        desc_q[b].row_addr   <= row_addr_q;
      end
    end

    `SGR_ASSERT(fill_into_fill_state,
                fill_wr_en && fill_wr_buf == BUF_W'(b) |-> buf_state_q[b] == BUF_FILL)
    `SGR_ASSERT(compute_reads_own_buffer,
                cmp_rd_en && cmp_rd_buf == BUF_W'(b) |-> buf_state_q[b] == BUF_COMPUTE)
    `SGR_ASSERT(compute_writes_own_buffer,
                cmp_wr_en && cmp_wr_buf == BUF_W'(b) |-> buf_state_q[b] == BUF_COMPUTE)
    `SGR_ASSERT(compute_second_write_own_buffer,
                cmp_wr2_en && cmp_wr2_buf == BUF_W'(b) |-> buf_state_q[b] == BUF_COMPUTE)
    `SGR_ASSERT(write_back_reads_own_buffer,
                wb_rd_en && wb_rd_buf == BUF_W'(b) |-> buf_state_q[b] == BUF_WB)
    `SGR_ASSERT(one_event_per_buffer, $onehot0(
                {
                  fill_fire && fill_ptr_q == BUF_W'(b),
                  fill_done[b],
                  cmp_take && cmp_ptr_q == BUF_W'(b),
                  cmp_done && cmp_done_buf == BUF_W'(b),
                  wb_fire && wb_ptr_q == BUF_W'(b),
                  wb_released && wb_released_buf == BUF_W'(b)
                }
                ))
  end

  // COMPLETION AND WATERMARK
  logic [NUM_BUFS-1:0] buf_slot;

  for (genvar b = 0; b < NUM_BUFS; b++) begin : g_buf_slot
    assign buf_slot[b] = desc_q[b].slot;
  end

  sgr_doppler_watermark #(
    .NUM_BUFS(NUM_BUFS)
  ) u_watermark (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ctx_i            (ctx_i),
    .frame_fire_i     (frame_fire),
    .frame_slot_i     (frame_slot_i),
    .buf_slot_i       (buf_slot),
    .done_slot_i      (done_slot),
    .done_plane_i     (done_plane),
    .done_row_i       (done_row),
    .done_err_i       (done_err),
    .clip_i           (wb_clip),
    .clip_slot_i      (wb_clip_slot),
    .fill_err_i       (fill_err),
    .fill_format_err_i(fill_format_err),
    .fill_err_buf_i   (fill_err_buf),
    .cmp_ovf_i        (cmp_ovf),
    .ecc_double_i     (ecc_double),
    .wm_valid_o       (wm_valid_o),
    .wm_slot_o        (wm_slot_o),
    .wm_count_o       (wm_count_o),
    .err_valid_o      (err_valid_o),
    .err_slot_o       (err_slot_o),
    .err_flags_o      (err_flags_o)
  );

  // CHECKS
  `SGR_ASSERT_KNOWN(frame_ready_known, frame_ready_o)
  `SGR_ASSERT(frame_held, frame_valid_i && !frame_ready_o |=> frame_valid_i && $stable(frame_slot_i
                                                                                          ))
  `SGR_COVER(fill_waits_for_buffer, frame_active_q && buf_state_q[fill_ptr_q] != BUF_FREE)
  `SGR_COVER(fill_waits_for_pair,
             frame_active_q && buf_state_q[fill_ptr_q] == BUF_FREE && !fill_room)
  `SGR_ASSERT(pair_inside_frame, fill_pair_q |-> frame_active_q)
  `SGR_ASSERT(
      compressed_tdm_n_even,
      frame_active_q && frame_compress && !frame_ddm |-> ctx_i[frame_slot_q].prof.n_log2 != '0)
  `SGR_ASSERT(pair_not_split,
              fill_fire && fill_last && frame_compress && !frame_ddm |-> fill_pair_q)
  `SGR_ASSERT(ddm_whole_runs, frame_active_q && frame_ddm |-> next_range_q[$clog2(DDM_RUN_PLANES)
                              -1:0] == '0 && 32'(ctx_i[frame_slot_q].prof.n_log2) >= $clog2
                              (DDM_RUN_PLANES))
  `SGR_ASSERT(run_planes_in_compute,
              cmp_plane_q != '0 |-> cmp_ddm && buf_state_q[cmp_ptr_q] == BUF_COMPUTE)
  `SGR_COVER(ddm_run_in_compute, cmp_fire && cmp_ddm && cmp_final)
  `SGR_ASSERT(pair_buffer_free, fill_pair_q |-> buf_state_q[fill_ptr_q] == BUF_FREE)
  `SGR_COVER(compute_waits_for_half, buf_state_q[cmp_ptr_q] == BUF_READY && !half_free[half_ptr_q])
  `SGR_COVER(frame_change_waits, buf_state_q[cmp_ptr_q] == BUF_READY && cmp_first && !cmp_idle)

endmodule
