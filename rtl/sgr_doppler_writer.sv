// Doppler write client: plane write-back and power rows as bursts, completions in order.
module sgr_doppler_writer
  import sgr_pkg::*;
#(
  parameter  int unsigned NUM_BUFS  = 3,
  parameter  int unsigned BUF_BEATS = LOOPS_MAX * NUM_VCH / 8,
  localparam int unsigned BUF_W     = $clog2(NUM_BUFS),
  localparam int unsigned BEAT_W    = $clog2(BUF_BEATS),
  localparam int unsigned COUNT_W   = BEAT_W + 1,
  localparam int unsigned WORD_AW   = $clog2(BUF_BEATS / 3)
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  // WRITE-BACK JOBS
  input  logic                       job_valid_i,
  output logic                       job_ready_o,
  input  logic    [       BUF_W-1:0] job_buf_i,
  input  addr_t                      job_addr_i,
  input  logic    [     COUNT_W-1:0] job_beats_i,
  input  logic                       job_slot_i,
  input  logic                       job_compress_i,
  output logic                       released_o,         // every beat of the buffer is read
  output logic    [       BUF_W-1:0] released_buf_o,
  // PLANE BUFFER READS
  output logic                       rd_en_o,
  output logic    [       BUF_W-1:0] rd_buf_o,
  output logic    [             1:0] rd_pair_o,
  output logic    [     WORD_AW-1:0] rd_addr_o,
  output logic                       rd_block_o,
  output logic    [     WORD_AW-1:0] rd_next_addr_o,
  input  cplx_t   [BFP_CHANNELS-1:0] rd_data_i,          // a raw beat in samples 0 to 7
  // POWER ROWS
  input  logic                       pow_burst_valid_i,
  output logic                       pow_burst_ready_o,
  input  addr_t                      pow_burst_addr_i,
  input  logic    [ BURST_LEN_W-1:0] pow_burst_len_i,
  input  logic                       pow_burst_slot_i,
  input  logic                       pow_burst_last_i,
  input  logic                       pow_beat_valid_i,
  output logic                       pow_beat_ready_o,
  input  beat_t                      pow_beat_i,
  // WRITE CLIENT
  output logic                       wr_req_valid_o,
  input  logic                       wr_req_ready_i,
  output wr_req_t                    wr_req_o,
  output beat_t                      wr_data_o,
  output strb_t                      wr_strb_o,
  input  logic                       wr_data_pop_i,
  input  logic                       wr_done_i,
  input  logic                       wr_err_i,
  // COMPLETIONS, IN REQUEST ORDER
  output logic                       done_slot_o,
  output logic                       done_plane_o,       // last write-back burst of a plane
  output logic                       done_row_o,         // last burst of a power row
  output logic                       done_err_o,
  // ENCODER CLIPS
  output logic                       clip_o,
  output logic                       clip_slot_o
);

  `include "sgr_assert.svh"

  localparam int unsigned DATA_DEPTH = 2 * MAX_BURST;
  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned OWNER_DEPTH = 8;
  localparam int unsigned DONE_DEPTH = 32;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned BURST_BYTES = MAX_BURST * BEAT_BYTES;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned BEAT_SAMPLES = AXI_DATA_W / $bits(cplx_t);

  typedef struct packed {
    addr_t addr;
    logic  slot;
    logic  last;
  } wb_burst_t;

  typedef struct packed {
    logic                   pow;
    logic [BURST_LEN_W-1:0] len;
  } owner_t;

  typedef struct packed {
    logic slot;
    logic plane;
    logic row;
  } pending_t;

  // WRITE-BACK READER
  // A compressed beat is one block of four words, encoded after the beat
  // register, so it reaches the data queue BFP_ENC_LATENCY cycles later.
  logic                                 active_q;
  logic                                 compress_q;
  logic      [     BFP_ENC_LATENCY-1:0] enc_stage_q;
  logic      [                     1:0] blocks_encoding;
  logic                                 block_in_flight;
  logic      [               BUF_W-1:0] buf_q;
  logic      [             COUNT_W-1:0] beat_q;
  logic      [             COUNT_W-1:0] beats_q;
  addr_t                                burst_addr_q;
  logic                                 slot_q;
  logic                                 issue;
  logic                                 issue_last;
  logic                                 issue_burst_end;
  logic      [$clog2(DATA_DEPTH+1)-1:0] data_count;
  logic                                 data_in_ready;
  logic                                 desc_in_ready;

  logic                                 read_q;
  logic                                 fetch_q;
  logic                                 beat_valid_q;
  logic                                 read_last_q;
  logic                                 read_burst_end_q;
  logic      [               BUF_W-1:0] read_buf_q;
  wb_burst_t                            read_burst_q;

  // A raw plane after a compressed one waits for the encoder to empty, so its
  // beats never pass blocks still in flight.
  assign job_ready_o = !active_q;
  assign issue = active_q && (compress_q || !block_in_flight) &&
      (32'(data_count) + 32'(read_q) + 32'(fetch_q) + 32'(beat_valid_q) + 32'(blocks_encoding)
       < DATA_DEPTH);
  assign issue_last = (beat_q + 1'b1 == beats_q);
  assign issue_burst_end = (beat_q[$clog2(MAX_BURST)-1:0] == '1);

  // Beat b sits in bank pair b mod 3 at word b / 3, kept in counters. Block b
  // takes its place from the same counters.
  logic         [        1:0] pair_q;
  logic         [WORD_AW-1:0] word_q;
  block_place_t               place;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q <= '0;
      word_q <= '0;
    end else if (job_valid_i && job_ready_o) begin
      pair_q <= '0;
      word_q <= '0;
    end else if (issue) begin
      if (pair_q == 2'd2) begin
        pair_q <= '0;
        word_q <= word_q + 1'b1;
      end else begin
        pair_q <= pair_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      compress_q   <= 1'b0;
      buf_q        <= '0;
      beat_q       <= '0;
      beats_q      <= '0;
      burst_addr_q <= '0;
      slot_q       <= 1'b0;
    end else if (job_valid_i && job_ready_o) begin
      active_q     <= 1'b1;
      compress_q   <= job_compress_i;
      buf_q        <= job_buf_i;
      beat_q       <= '0;
      beats_q      <= job_beats_i;
      burst_addr_q <= job_addr_i;
      slot_q       <= job_slot_i;
    end else if (issue) begin
      beat_q <= beat_q + 1'b1;
      if (issue_burst_end) begin
        burst_addr_q <= burst_addr_q + addr_t'(BURST_BYTES);
      end
      if (issue_last) begin
        active_q <= 1'b0;
      end
    end
  end

  assign place          = block_place(pair_q, PLANE_WORD_W'(word_q));

  assign rd_en_o        = issue;
  assign rd_buf_o       = buf_q;
  assign rd_pair_o      = compress_q ? place.pair : pair_q;
  assign rd_addr_o      = compress_q ? WORD_AW'(place.word) : word_q;
  assign rd_block_o     = compress_q;
  assign rd_next_addr_o = WORD_AW'(place.next_word);

  logic read_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q           <= 1'b0;
      read_last_q      <= 1'b0;
      read_burst_end_q <= 1'b0;
      read_block_q     <= 1'b0;
    end else begin
      read_q           <= issue;
      read_last_q      <= issue && issue_last;
      read_burst_end_q <= issue && issue_burst_end;
      read_block_q     <= issue && compress_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      read_buf_q        <= buf_q;
      read_burst_q.addr <= burst_addr_q;
      read_burst_q.slot <= slot_q;
      read_burst_q.last <= issue_last;
    end
  end

  // DECODE CYCLE
  // The plane buffer decodes the beat one cycle after the RAM read.
  logic      fetch_burst_end_q;
  logic      fetch_block_q;
  wb_burst_t fetch_burst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q           <= 1'b0;
      fetch_burst_end_q <= 1'b0;
      fetch_block_q     <= 1'b0;
    end else begin
      fetch_q           <= read_q;
      fetch_burst_end_q <= read_burst_end_q;
      fetch_block_q     <= read_block_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      fetch_burst_q <= read_burst_q;
    end
  end

  // BEAT REGISTER
  logic                         beat_burst_end_q;
  logic                         beat_block_q;
  cplx_t     [BFP_CHANNELS-1:0] wb_data_q;
  wb_burst_t                    beat_burst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q     <= 1'b0;
      beat_burst_end_q <= 1'b0;
      beat_block_q     <= 1'b0;
    end else begin
      beat_valid_q     <= fetch_q;
      beat_burst_end_q <= fetch_burst_end_q;
      beat_block_q     <= fetch_block_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_q) begin
      wb_data_q[BEAT_SAMPLES-1:0] <= rd_data_i[BEAT_SAMPLES-1:0];
      beat_burst_q <= fetch_burst_q;
    end
    if (fetch_block_q) begin
      wb_data_q[BFP_CHANNELS-1:BEAT_SAMPLES] <= rd_data_i[BFP_CHANNELS-1:BEAT_SAMPLES];
    end
  end

  assign released_o     = read_last_q;
  assign released_buf_o = read_buf_q;

  // BLOCK ENCODER
  // The burst descriptor and the end marker travel beside the encoder.
  logic                             enc_start;
  logic                             enc_valid;
  bfp_block_t                       enc_block;
  logic                             enc_clip;
  logic       [BFP_ENC_LATENCY-1:0] enc_end_q;
  wb_burst_t  [BFP_ENC_LATENCY-1:0] enc_burst_q;

  assign enc_start = beat_valid_q && beat_block_q;

  sgr_bfp_enc u_encoder (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(enc_start),
    .data_i (wb_data_q),
    .valid_o(enc_valid),
    .block_o(enc_block),
    .clip_o (enc_clip)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_stage_q <= '0;
      enc_end_q   <= '0;
    end else begin
      enc_stage_q <= {enc_stage_q[BFP_ENC_LATENCY-2:0], enc_start};
      enc_end_q   <= {enc_end_q[BFP_ENC_LATENCY-2:0], enc_start && beat_burst_end_q};
    end
  end

  always_ff @(posedge clk_i) begin
    enc_burst_q <= {enc_burst_q[BFP_ENC_LATENCY-2:0], beat_burst_q};
  end

  assign blocks_encoding = 2'($countones(enc_stage_q));
  assign block_in_flight = read_block_q || fetch_block_q || (beat_valid_q && beat_block_q) ||
      (enc_stage_q != '0);
  assign clip_o = enc_valid && enc_clip;
  assign clip_slot_o = enc_burst_q[BFP_ENC_LATENCY-1].slot;

  // DATA QUEUE INPUT
  logic      queue_valid;
  beat_t     queue_data;
  logic      queue_burst_end;
  wb_burst_t queue_burst;

  assign queue_valid = (beat_valid_q && !beat_block_q) || enc_valid;
  assign queue_data = enc_valid ? beat_t'(enc_block) : beat_t'(wb_data_q[BEAT_SAMPLES-1:0]);
  assign queue_burst_end = enc_valid ? enc_end_q[BFP_ENC_LATENCY-1] :
      (beat_burst_end_q && !beat_block_q);
  assign queue_burst = enc_valid ? enc_burst_q[BFP_ENC_LATENCY-1] : beat_burst_q;

  // WRITE-BACK QUEUES
  logic                                 wb_beat_valid;
  logic                                 wb_beat_ready;
  beat_t                                wb_beat;
  logic                                 wb_burst_valid;
  logic                                 wb_burst_ready;
  wb_burst_t                            wb_burst;
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [$clog2(DESC_DEPTH+1)-1:0] wb_burst_count;  // the data count bounds it
  /* verilator lint_on UNUSEDSIGNAL */

  sgr_fifo #(
    .WIDTH(AXI_DATA_W),
    .DEPTH(DATA_DEPTH)
  ) u_data (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (queue_valid),
    .in_ready_o (data_in_ready),
    .in_data_i  (queue_data),
    .out_valid_o(wb_beat_valid),
    .out_ready_i(wb_beat_ready),
    .out_data_o (wb_beat),
    .count_o    (data_count)
  );

  sgr_fifo #(
    .WIDTH($bits(wb_burst_t)),
    .DEPTH(DESC_DEPTH)
  ) u_bursts (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (queue_burst_end),
    .in_ready_o (desc_in_ready),
    .in_data_i  (queue_burst),
    .out_valid_o(wb_burst_valid),
    .out_ready_i(wb_burst_ready),
    .out_data_o (wb_burst),
    .count_o    (wb_burst_count)
  );

  // REQUEST REGISTER
  // Power rows go first because they are short and hold back the watermark.
  logic                                 req_valid_q;
  wr_req_t                              req_q;
  logic                                 req_pow_q;
  pending_t                             req_pending_q;
  logic                                 req_fire;
  logic                                 req_load;
  logic                                 take_pow;
  logic                                 take_wb;
  logic     [$clog2(OWNER_DEPTH+1)-1:0] owner_count;
  logic     [ $clog2(DONE_DEPTH+1)-1:0] done_count;
  logic                                 room;

  assign req_fire = req_valid_q && wr_req_ready_i;
  assign room = (32'(owner_count) + 2 <= OWNER_DEPTH) && (32'(done_count) + 2 <= DONE_DEPTH);
  assign req_load = !req_valid_q || req_fire;
  assign take_pow = req_load && room && pow_burst_valid_i;
  assign take_wb = req_load && room && !pow_burst_valid_i && wb_burst_valid;

  assign pow_burst_ready_o = take_pow;
  assign wb_burst_ready = take_wb;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= take_pow || take_wb;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_pow) begin
      req_q.addr          <= pow_burst_addr_i;
      req_q.len           <= pow_burst_len_i;
      req_pow_q           <= 1'b1;
      req_pending_q.slot  <= pow_burst_slot_i;
      req_pending_q.plane <= 1'b0;
      req_pending_q.row   <= pow_burst_last_i;
    end else if (take_wb) begin
      req_q.addr          <= wb_burst.addr;
      req_q.len           <= BURST_LEN_W'(MAX_BURST - 1);
      req_pow_q           <= 1'b0;
      req_pending_q.slot  <= wb_burst.slot;
      req_pending_q.plane <= wb_burst.last;
      req_pending_q.row   <= 1'b0;
    end
  end

  assign wr_req_valid_o = req_valid_q;
  assign wr_req_o       = req_q;
  assign wr_strb_o      = '1;

  // DATA ORDER
  // The port may pop the first beat in the cycle of the request handshake,
  // before the owner entry is queued, so the request register stands in then.
  // A one-beat power row is then complete and queues no owner entry.
  logic                     owner_valid;
  logic                     owner_push;
  owner_t                   owner;
  logic                     owner_pop;
  logic                     owner_in_ready;
  logic                     data_pow;
  logic   [BURST_LEN_W-1:0] data_len;
  logic   [BURST_LEN_W-1:0] data_beat_q;

  sgr_fifo #(
    .WIDTH($bits(owner_t)),
    .DEPTH(OWNER_DEPTH)
  ) u_owner (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (owner_push),
    .in_ready_o (owner_in_ready),
    .in_data_i  ({req_pow_q, req_q.len}),
    .out_valid_o(owner_valid),
    .out_ready_i(owner_pop),
    .out_data_o (owner),
    .count_o    (owner_count)
  );

  assign owner_push       = req_fire && !(wr_data_pop_i && !owner_valid && req_q.len == '0);
  assign data_pow         = owner_valid ? owner.pow : req_pow_q;
  assign data_len         = owner_valid ? owner.len : req_q.len;
  assign owner_pop        = wr_data_pop_i && (data_beat_q == data_len);

  assign wr_data_o        = data_pow ? pow_beat_i : wb_beat;
  assign wb_beat_ready    = wr_data_pop_i && !data_pow;
  assign pow_beat_ready_o = wr_data_pop_i && data_pow;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_beat_q <= '0;
    end else if (wr_data_pop_i) begin
      data_beat_q <= (data_beat_q == data_len) ? '0 : data_beat_q + 1'b1;
    end
  end

  // COMPLETIONS
  logic     pending_valid;
  logic     pending_in_ready;
  pending_t pending;

  sgr_fifo #(
    .WIDTH($bits(pending_t)),
    .DEPTH(DONE_DEPTH)
  ) u_pending (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (req_fire),
    .in_ready_o (pending_in_ready),
    .in_data_i  (req_pending_q),
    .out_valid_o(pending_valid),
    .out_ready_i(wr_done_i),
    .out_data_o (pending),
    .count_o    (done_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_slot_o  <= 1'b0;
      done_plane_o <= 1'b0;
      done_row_o   <= 1'b0;
      done_err_o   <= 1'b0;
    end else begin
      done_slot_o  <= pending.slot;
      done_plane_o <= wr_done_i && pending.plane;
      done_row_o   <= wr_done_i && pending.row;
      done_err_o   <= wr_done_i && wr_err_i;
    end
  end

  // CHECKS
  `SGR_ASSERT_KNOWN(req_valid_known, wr_req_valid_o)
  `SGR_ASSERT_KNOWN(pop_known, wr_data_pop_i)
  `SGR_ASSERT_KNOWN(done_known, wr_done_i)
  `SGR_ASSERT(req_held, wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(wr_req_o))
  `SGR_ASSERT(data_never_full, queue_valid |-> data_in_ready)
  `SGR_ASSERT(bursts_never_full, queue_burst_end |-> desc_in_ready)
  `SGR_ASSERT(one_beat_into_queue, !(enc_valid && beat_valid_q && !beat_block_q))
  `SGR_ASSERT(encoder_in_step, enc_valid == enc_stage_q[BFP_ENC_LATENCY-1])
  `SGR_ASSERT_INIT(encoding_count_fits, BFP_ENC_LATENCY < 4)
  `SGR_ASSERT_INIT(word_fits, WORD_AW <= PLANE_WORD_W)
  `SGR_ASSERT(pop_has_request, wr_data_pop_i |-> owner_valid || req_fire)
  `SGR_ASSERT(pop_has_data, wr_data_pop_i |-> (data_pow ? pow_beat_valid_i : wb_beat_valid))
  `SGR_COVER(pop_in_handshake_cycle, wr_data_pop_i && !owner_valid)
  `SGR_COVER(one_beat_burst_in_handshake_cycle, req_fire && !owner_push)
  `SGR_COVER(power_row_between_bursts, take_pow && wb_burst_valid)
  `SGR_ASSERT(done_has_request, wr_done_i |-> pending_valid)
  `SGR_ASSERT(owner_never_full, req_fire |-> owner_in_ready)
  `SGR_ASSERT(pending_never_full, req_fire |-> pending_in_ready)
  `SGR_ASSERT(req_within_4k, wr_req_valid_o |-> 32'(wr_req_o.addr[$clog2(PAGE_BYTES)
                             -1:0]) + (32'(wr_req_o.len) + 1) * BEAT_BYTES <= PAGE_BYTES)
  `SGR_ASSERT(job_whole_bursts, job_valid_i |-> job_beats_i[$clog2(MAX_BURST)-1:0] == '0)

endmodule
