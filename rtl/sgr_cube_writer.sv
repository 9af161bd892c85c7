// Tile buffers, block staging and burst generation for the range-major cube.
`include "sgr_assert.svh"

module sgr_cube_writer
  import sgr_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  frame_ctx_t  [        1:0] ctx_i,
  // RANGE BINS
  input  logic                      in_valid_i,
  output logic                      in_ready_o,
  input  bin_beat_t                 in_i,
  // GRANT AND ABORT OF A FRAME
  input  logic                      grant_i,
  input  logic                      grant_slot_i,
  input  logic                      abort_i,
  input  logic                      abort_slot_i,
  input  logic        [FRAME_W-1:0] abort_frame_i,
  // MEMORY PORT WRITE CLIENT
  output logic                      wr_req_valid_o,
  input  logic                      wr_req_ready_i,
  output wr_req_t                   wr_req_o,
  output beat_t                     wr_data_o,
  output strb_t                     wr_strb_o,
  input  logic                      wr_data_pop_i,
  input  logic                      wr_done_i,
  input  logic                      wr_err_i,
  // COMPLETION
  output logic                      front_done_o,
  output logic                      front_done_slot_o,
  output logic                      abort_done_o,
  output logic                      abort_done_slot_o,
  // FRAME ERRORS
  output logic                      err_valid_o,
  output logic                      err_slot_o,
  output err_flags_t                err_flags_o,
  // TILE BUFFER ECC
  input  ecc_inject_t               ecc_inject_i,
  output ecc_event_t                ecc_event_o
);

  localparam int unsigned TILE_W = $clog2(TILE_CHIRPS);
  localparam int unsigned BEATS_PER_BIN = 8;
  localparam int unsigned BEAT_W = 3;
  localparam int unsigned TILE_ADDR_W = RANGE_W + BEAT_W;  // bin and beat in a tile
  localparam int unsigned TILE_NUM_W = CHIRP_W - TILE_W;
  localparam int unsigned MAX_OUT = 32;  // bursts accepted and not yet done
  localparam int unsigned OUT_W = $clog2(MAX_OUT) + 1;
  localparam int unsigned BIN_BYTES_W = $clog2(NUM_VCH * 4) + 1;
  localparam int unsigned BLOCK_TILE_CHIRPS = 2 * TILE_CHIRPS;  // chirps of a compressed tile
  localparam int unsigned BLOCK_TILE_W = $clog2(BLOCK_TILE_CHIRPS);
  localparam int unsigned BLOCK_CHIRPS = BFP_CHANNELS / NUM_RX;  // chirps of a block
  localparam int unsigned BLOCK_W = $clog2(BLOCK_CHIRPS);
  localparam int unsigned POS_W = 3;  // pair position in a block
  localparam int unsigned LAST_POSITION = 7;
  localparam int unsigned CODE_W = 64 + sgr_secded_pkg::check_width(64);

  typedef enum logic [1:0] {
    TileEmpty   = 2'd0,
    TileFilling = 2'd1,
    TileFull    = 2'd2
  } tile_state_e;

  typedef struct packed {
    logic                  slot;
    logic [FRAME_W-1:0]    frame;
    logic [TILE_NUM_W-1:0] number;    // tile of the frame
    logic [NLOG2_W-1:0]    n_log2;
    logic                  last;      // last tile of the frame
    logic                  compress;
  } tile_tag_t;

  typedef struct packed {
    logic               slot;
    logic [FRAME_W-1:0] frame;
    logic [CHIRP_W-1:0] chirp;
    logic [NLOG2_W-1:0] n_log2;
    logic               last_chirp;
    logic [RANGE_W-1:0] bin;
    logic               complete;    // last block of its tile
  } block_tag_t;

  // TILE STATE
  tile_state_e [1:0] tile_state_q, tile_state_d;
  tile_tag_t [1:0] tile_tag_q, tile_tag_d;
  logic [1:0] tile_abort_q, tile_abort_d;
  logic [1:0] tile_req_done_q, tile_req_done_d;
  logic [1:0][RANGE_W:0] tile_req_count_q, tile_req_count_d;
  logic fill_q, fill_d;  // tile being filled
  logic req_tile_q, req_tile_d;  // tile whose bursts are requested
  logic data_tile_q, data_tile_d;  // tile whose beats are popped
  logic [TILE_ADDR_W:0] data_ptr_q, data_ptr_d;
  logic [1:0] warm_q, warm_d;  // first beat of the tile has reached the queue

  // INPUT REGISTERS
  // Range bins, grants and aborts are registered at the boundary, so that no
  // port reaches the tile address logic in the cycle that decodes it. All take
  // the same cycle, so the unit sees them in the order they came. The
  // compress bit of a beat's slot travels with the beat.
  logic                            beat_valid;
  logic                            beat_ready;
  bin_beat_t                       beat;
  logic      [$bits(bin_beat_t):0] in_data;
  logic      [$bits(bin_beat_t):0] beat_data;
  logic                            grant_q;
  logic                            grant_slot_q;
  logic                            abort_q;
  logic                            abort_slot_q;
  logic      [        FRAME_W-1:0] abort_frame_q;

  assign in_data = {ctx_i[in_i.desc.slot].prof.compress, in_i};

  sgr_skid #(
    .WIDTH($bits(bin_beat_t) + 1)
  ) u_input (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_data_i  (in_data),
    .out_valid_o(beat_valid),
    .out_ready_i(beat_ready),
    .out_data_o (beat_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= 1'b0;
      grant_slot_q <= 1'b0;
      abort_q <= 1'b0;
      abort_slot_q <= 1'b0;
      abort_frame_q <= '0;
    end else begin
      grant_q <= grant_i;
      grant_slot_q <= grant_slot_i;
      abort_q <= abort_i;
      abort_slot_q <= abort_slot_i;
      abort_frame_q <= abort_frame_i;
    end
  end

  // LIVE FRAME PER SLOT
  // A beat or block is taken only for the frame that holds its slot now and
  // is not aborted. An abort in this cycle names the slot's frame.
  logic [1:0][FRAME_W-1:0] live_frame;
  logic [1:0]              live_aborted;

  function automatic logic live(input logic slot, input logic [FRAME_W-1:0] frame);
    return frame == live_frame[slot] && !live_aborted[slot] && !(abort_q && abort_slot_q == slot);
  endfunction

  // INPUT
  logic                     accept;
  logic                     discard;
  logic                     take;
  logic                     write;
  logic                     compress;
  logic       [CHIRP_W-1:0] chirp_in_block;
  logic       [  POS_W-1:0] position;
  logic                     last_position;
  logic       [ TILE_W-1:0] chirp_in_tile;
  logic       [        4:0] word;  // 32 two-sample words per bin and tile
  logic       [        1:0] write_bank;
  logic                     fill_room;

  // BLOCKS IN FLIGHT
  // A raw beat waits until every block is in the tile buffer. The last pair
  // of a block waits while a block that completes its tile is in flight,
  // because the blocks behind it would go to the other tile.
  logic                     stage_busy;
  logic                     stage_completing;
  logic                     stage_valid;
  logic                     stage_complete;
  block_tag_t               stage_tag;
  logic                     block_valid;
  bfp_block_t               block;
  logic                     block_clip;
  logic                     block_double;
  block_tag_t               block_tag;
  logic                     block_discard;
  logic                     block_write;

  assign {compress, beat} = beat_data;
  assign chirp_in_block = beat.desc.chirp & CHIRP_W'(BLOCK_CHIRPS - 1);
  assign position = POS_W'(chirp_in_block * CHIRP_W'(NUM_PAIRS)) | POS_W'(beat.pair);
  assign last_position = position == POS_W'(LAST_POSITION);
  assign fill_room = tile_state_q[fill_q] != TileFull;

  always_comb begin
    if (!compress) begin
      beat_ready = fill_room && !stage_busy;
    end else if (last_position) begin
      beat_ready = fill_room && !stage_completing;
    end else begin
      beat_ready = 1'b1;
    end
  end

  assign accept = beat_valid && beat_ready;
  assign discard = !live(beat.desc.slot, beat.desc.frame);
  assign take = accept && !discard;
  assign write = take && !compress;
  assign stage_valid = take && compress;
  assign stage_complete = beat.last &&
      beat.desc.chirp[BLOCK_TILE_W-1:0] == BLOCK_TILE_W'(BLOCK_TILE_CHIRPS - 1);
  assign chirp_in_tile = beat.desc.chirp[TILE_W-1:0];
  assign word = {chirp_in_tile, beat.pair};
  assign write_bank = word[1:0];

  assign stage_tag.slot = beat.desc.slot;
  assign stage_tag.frame = beat.desc.frame;
  assign stage_tag.chirp = beat.desc.chirp;
  assign stage_tag.n_log2 = beat.desc.n_log2;
  assign stage_tag.last_chirp = beat.desc.last_chirp;
  assign stage_tag.bin = beat.bin;
  assign stage_tag.complete = stage_complete;

  // Blocks of an aborted frame are dropped on their way out of the encoder
  assign block_discard = !live(block_tag.slot, block_tag.frame);
  assign block_write = block_valid && !block_discard;

  // TILE WRITE
  // A raw beat writes one bank, a block all four at word bin * 8 + j.
  logic                   fill_write;
  logic                   fill_slot;
  logic [    FRAME_W-1:0] fill_frame;
  logic [ TILE_NUM_W-1:0] fill_number;
  logic [    NLOG2_W-1:0] fill_n_log2;
  logic                   fill_last_chirp;
  logic [TILE_ADDR_W-1:0] write_addr;
  logic                   tile_complete;

  assign fill_write = write || block_write;
  assign fill_slot = block_write ? block_tag.slot : beat.desc.slot;
  assign fill_frame = block_write ? block_tag.frame : beat.desc.frame;
  assign fill_number = block_write ? TILE_NUM_W'(block_tag.chirp >> BLOCK_TILE_W) :
      beat.desc.chirp[CHIRP_W-1:TILE_W];
  assign fill_n_log2 = block_write ? block_tag.n_log2 : beat.desc.n_log2;
  assign fill_last_chirp = block_write ? block_tag.last_chirp : beat.desc.last_chirp;
  assign write_addr = block_write ?
      {block_tag.bin, BEAT_W'(block_tag.chirp[BLOCK_TILE_W-1:0] >> BLOCK_W)} :
      {beat.bin, word[4:2]};
  assign tile_complete = (write && beat.last && chirp_in_tile == TILE_W'(TILE_CHIRPS - 1)) ||
      (block_write && block_tag.complete);

  // REQUESTS
  logic              req_hold_q;
  logic              addr_ok_q;
  addr_t             req_addr_q;
  addr_t             plane_bytes_q;
  logic              can_issue;
  logic              req_accept;
  logic              req_last;
  logic              req_slot;
  logic  [  OUT_W:0] out_total;
  logic  [RANGE_W:0] req_n;

  assign req_slot = tile_tag_q[req_tile_q].slot;
  assign req_n = (RANGE_W + 1)'(1) << tile_tag_q[req_tile_q].n_log2;
  assign can_issue = tile_state_q[req_tile_q] == TileFull && !tile_abort_q[req_tile_q] &&
      !tile_req_done_q[req_tile_q] && addr_ok_q && warm_q[req_tile_q] &&
      out_total < (OUT_W + 1)'(MAX_OUT);
  assign wr_req_valid_o = can_issue || req_hold_q;
  assign req_accept = wr_req_valid_o && wr_req_ready_i;
  assign req_last = tile_req_count_q[req_tile_q] == req_n - 1'b1;
  assign wr_req_o.addr = req_addr_q;
  assign wr_req_o.len = BURST_LEN_W'(BEATS_PER_BIN - 1);

  // DATA
  // Beats are popped from the head of the buffer's queue, which reads ahead
  // of the requests. A tile's requests wait until its first beat is queued,
  // so the memory port never pops a beat that is not there.
  logic [TILE_ADDR_W:0] data_next;
  logic [TILE_ADDR_W:0] data_end;
  logic                 data_release;
  logic                 data_abort_now;
  logic                 head_valid;
  logic                 head_tile;
  logic                 arrive;
  logic                 arrive_tile;
  logic                 ecc_double;

  assign data_next = data_ptr_q + (TILE_ADDR_W + 1)'(wr_data_pop_i);
  assign data_end = {tile_req_count_q[data_tile_q], BEAT_W'(0)};
  assign data_release = tile_state_q[data_tile_q] == TileFull && tile_req_done_q[data_tile_q] &&
      data_next == data_end;
  assign data_abort_now = abort_q && abort_slot_q == tile_tag_q[data_tile_q].slot &&
      abort_frame_q == tile_tag_q[data_tile_q].frame;

  assign wr_strb_o = (tile_abort_q[data_tile_q] || data_abort_now) ? '0 : '1;

  always_comb begin
    data_tile_d = data_tile_q;
    data_ptr_d = data_next;
    warm_d = warm_q;
    if (arrive) begin
      warm_d[arrive_tile] = 1'b1;
    end
    if (data_release) begin
      data_tile_d = !data_tile_q;
      data_ptr_d = '0;
      warm_d[data_tile_q] = 1'b0;
    end
  end

  // READ AHEAD
  // The read side runs through a full tile up to its end, or up to its last
  // requested beat once requests have stopped. Beats read past that point of
  // an aborted tile are dropped from the queue when the tile is released.
  logic                 rd_tile_q;
  logic [TILE_ADDR_W:0] rd_ptr_q;
  logic [          1:0] rd_finished_q;  // read side is done with the tile
  logic                 rd_live;
  logic [TILE_ADDR_W:0] rd_full_end;
  logic [TILE_ADDR_W:0] rd_req_end;
  logic                 rd_want;
  logic                 rd_ready;
  logic                 rd_fire;
  logic [TILE_ADDR_W:0] rd_next;
  logic                 rd_finish;

  assign rd_live = tile_state_q[rd_tile_q] == TileFull && !rd_finished_q[rd_tile_q];
  assign rd_full_end = (TILE_ADDR_W + 1)'(BEATS_PER_BIN) << tile_tag_q[rd_tile_q].n_log2;
  assign rd_req_end = {tile_req_count_q[rd_tile_q], BEAT_W'(0)};
  assign rd_want = rd_live && rd_ptr_q < rd_full_end &&
      !(tile_req_done_q[rd_tile_q] && rd_ptr_q >= rd_req_end);
  assign rd_fire = rd_want && rd_ready && !(data_release && rd_tile_q == data_tile_q);
  assign rd_next = rd_ptr_q + (TILE_ADDR_W + 1)'(rd_fire);
  assign rd_finish = rd_live && (rd_next == rd_full_end ||
      (tile_req_done_q[rd_tile_q] && rd_next >= rd_req_end));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_tile_q <= 1'b0;
      rd_ptr_q <= '0;
      rd_finished_q <= '0;
    end else begin
      rd_ptr_q <= rd_next;
      if (rd_finish) begin
        rd_finished_q[rd_tile_q] <= 1'b1;
      end
      if (rd_finish) begin
        rd_tile_q <= !rd_tile_q;
        rd_ptr_q  <= '0;
      end
      if (data_release) begin
        rd_finished_q[data_tile_q] <= 1'b0;
      end
    end
  end

  // BLOCK STAGING
  logic [            6:0] stage_write;
  logic [     CODE_W-1:0] stage_flip;
  logic [ECC_COUNT_W-1:0] stage_corrected;
  logic [ECC_COUNT_W-1:0] stage_uncorrectable;
  logic [ ECC_ADDR_W-1:0] stage_double_addr;

  sgr_cube_stage #(
    .TAG_W($bits(block_tag_t))
  ) u_stage (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .valid_i        (stage_valid),
    .complete_i     (stage_complete),
    .position_i     (position),
    .bin_i          (beat.bin),
    .pair_i         (beat.sample),
    .tag_i          (stage_tag),
    .valid_o        (block_valid),
    .block_o        (block),
    .clip_o         (block_clip),
    .double_o       (block_double),
    .tag_o          (block_tag),
    .busy_o         (stage_busy),
    .completing_o   (stage_completing),
    .write_o        (stage_write),
    .flip_i         (stage_flip),
    .corrected_o    (stage_corrected),
    .uncorrectable_o(stage_uncorrectable),
    .double_addr_o  (stage_double_addr)
  );

  sgr_tile_buffer u_buffer (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .write_i              (write),
    .write_tile_i         (fill_q),
    .write_bank_i         (write_bank),
    .write_addr_i         (write_addr),
    .write_data_i         (beat.sample),
    .block_write_i        (block_write),
    .block_data_i         (block),
    .read_ready_o         (rd_ready),
    .read_i               (rd_want),
    .read_tile_i          (rd_tile_q),
    .read_addr_i          (rd_ptr_q[TILE_ADDR_W-1:0]),
    .flush_i              (data_release),
    .flush_tile_i         (data_tile_q),
    .head_valid_o         (head_valid),
    .head_pop_i           (wr_data_pop_i),
    .head_tile_o          (head_tile),
    .head_data_o          (wr_data_o),
    .arrive_o             (arrive),
    .arrive_tile_o        (arrive_tile),
    .double_o             (ecc_double),
    .ecc_inject_i         (ecc_inject_i),
    .stage_write_i        (stage_write),
    .stage_flip_o         (stage_flip),
    .stage_corrected_i    (stage_corrected),
    .stage_uncorrectable_i(stage_uncorrectable),
    .stage_double_addr_i  (stage_double_addr),
    .ecc_event_o          (ecc_event_o)
  );

  // TILE UPDATE
  always_comb begin
    tile_state_d = tile_state_q;
    tile_tag_d = tile_tag_q;
    tile_abort_d = tile_abort_q;
    tile_req_done_d = tile_req_done_q;
    tile_req_count_d = tile_req_count_q;
    fill_d = fill_q;
    req_tile_d = req_tile_q;

    // Fill
    if (fill_write) begin
      if (tile_state_q[fill_q] == TileEmpty) begin
        tile_state_d[fill_q] = TileFilling;
        tile_tag_d[fill_q].slot = fill_slot;
        tile_tag_d[fill_q].frame = fill_frame;
        tile_tag_d[fill_q].number = fill_number;
        tile_tag_d[fill_q].n_log2 = fill_n_log2;
        tile_tag_d[fill_q].compress = block_write;
        tile_abort_d[fill_q] = 1'b0;
        tile_req_done_d[fill_q] = 1'b0;
        tile_req_count_d[fill_q] = '0;
      end
      if (tile_complete) begin
        tile_state_d[fill_q] = TileFull;
        tile_tag_d[fill_q].last = fill_last_chirp;
        fill_d = !fill_q;
      end
    end

    // Requests
    if (req_accept) begin
      tile_req_count_d[req_tile_q] = tile_req_count_q[req_tile_q] + 1'b1;
      if (req_last) begin
        tile_req_done_d[req_tile_q] = 1'b1;
        req_tile_d = !req_tile_q;
      end
    end else if (tile_state_q[req_tile_q] == TileFull && tile_abort_q[req_tile_q] &&
                 !tile_req_done_q[req_tile_q] && !req_hold_q) begin
      tile_req_done_d[req_tile_q] = 1'b1;
      req_tile_d = !req_tile_q;
    end

    // Release after the last beat
    if (data_release) begin
      tile_state_d[data_tile_q] = TileEmpty;
    end

    // Abort, which drops a partial tile and stops a full one
    if (abort_q) begin
      for (int t = 0; t < 2; t++) begin
        if (tile_state_q[t] != TileEmpty && tile_tag_q[t].slot == abort_slot_q &&
            tile_tag_q[t].frame == abort_frame_q) begin
          if (tile_state_q[t] == TileFilling) begin
            tile_state_d[t] = TileEmpty;
          end else begin
            tile_abort_d[t] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_state_q <= {TileEmpty, TileEmpty};
      tile_tag_q <= '0;
      tile_abort_q <= '0;
      tile_req_done_q <= '0;
      tile_req_count_q <= '0;
      fill_q <= 1'b0;
      req_tile_q <= 1'b0;
      data_tile_q <= 1'b0;
      data_ptr_q <= '0;
      warm_q <= '0;
    end else begin
      tile_state_q <= tile_state_d;
      tile_tag_q <= tile_tag_d;
      tile_abort_q <= tile_abort_d;
      tile_req_done_q <= tile_req_done_d;
      tile_req_count_q <= tile_req_count_d;
      fill_q <= fill_d;
      req_tile_q <= req_tile_d;
      data_tile_q <= data_tile_d;
      data_ptr_q <= data_ptr_d;
      warm_q <= warm_d;
    end
  end

  // BURST ADDRESS
  // The first burst of a tile starts at cube_base + tile * 256 and each
  // further bin adds one plane of L * NUM_VCH * 4 bytes in TDM or
  // L * NUM_RX * 4 bytes in DDM, or half that for a compressed tile.
  addr_t row_bytes;

  assign row_bytes = (ctx_i[req_slot].prof.mimo == MIMO_DDM) ?
      addr_t'(BIN_BYTES_W'(NUM_RX * 4)) : addr_t'(BIN_BYTES_W'(NUM_VCH * 4));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_hold_q <= 1'b0;
      addr_ok_q <= 1'b0;
      req_addr_q <= '0;
      plane_bytes_q <= '0;
    end else begin
      req_hold_q <= wr_req_valid_o && !wr_req_ready_i;
      if (req_tile_d != req_tile_q) begin
        addr_ok_q <= 1'b0;
      end else if (!addr_ok_q && tile_state_q[req_tile_q] == TileFull &&
                   !tile_req_done_q[req_tile_q]) begin
        addr_ok_q <= 1'b1;
        req_addr_q <= ctx_i[req_slot].cube_base + (addr_t'(tile_tag_q[req_tile_q].number) << 8);
        plane_bytes_q <= (row_bytes << ctx_i[req_slot].prof.l_log2) >>
            tile_tag_q[req_tile_q].compress;
      end else if (req_accept) begin
        req_addr_q <= req_addr_q + plane_bytes_q;
      end
    end
  end

  // FRAMES
  // Beats read ahead of an aborted tile are not flagged, since the slot
  // may already belong to the next frame when they arrive.
  logic frame_issued;
  logic tile_double;

  assign frame_issued = req_accept && req_last && tile_tag_q[req_tile_q].last &&
      !tile_abort_q[req_tile_q];
  assign tile_double = ecc_double && !tile_abort_q[arrive_tile];

  sgr_cube_writer_frames #(
    .MAX_OUT(MAX_OUT)
  ) u_frames (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .req_accept_i      (req_accept),
    .req_slot_i        (req_slot),
    .req_hold_i        (req_hold_q),
    .frame_issued_i    (frame_issued),
    .wr_done_i         (wr_done_i),
    .wr_err_i          (wr_err_i),
    .out_total_o       (out_total),
    .in_take_i         (take),
    .in_slot_i         (beat.desc.slot),
    .in_err_i          (beat.desc.err),
    .block_write_i     (block_write),
    .block_slot_i      (block_tag.slot),
    .block_clip_i      (block_clip),
    .block_double_i    (block_double),
    .tile_double_i     (tile_double),
    .tile_double_slot_i(tile_tag_q[arrive_tile].slot),
    .slot_frame_i      ({ctx_i[1].frame, ctx_i[0].frame}),
    .grant_i           (grant_q),
    .grant_slot_i      (grant_slot_q),
    .abort_i           (abort_q),
    .abort_slot_i      (abort_slot_q),
    .live_frame_o      (live_frame),
    .live_aborted_o    (live_aborted),
    .front_done_o      (front_done_o),
    .front_done_slot_o (front_done_slot_o),
    .abort_done_o      (abort_done_o),
    .abort_done_slot_o (abort_done_slot_o),
    .err_valid_o       (err_valid_o),
    .err_slot_o        (err_slot_o),
    .err_flags_o       (err_flags_o)
  );

  // CHECKS
  logic [OUT_W+BEAT_W:0] owed_q;  // beats accepted and not yet popped

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + (req_accept ? (OUT_W + BEAT_W + 1)'(BEATS_PER_BIN) : '0) -
          (OUT_W + BEAT_W + 1)'(wr_data_pop_i);
    end
  end

  `SGR_ASSERT(req_stable, wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(wr_req_o))
  `SGR_ASSERT(pop_only_owed, wr_data_pop_i |-> owed_q != '0)
  `SGR_ASSERT(pop_only_queued, wr_data_pop_i |-> head_valid && head_tile == data_tile_q)
  `SGR_ASSERT(pop_inside_tile,
              wr_data_pop_i |-> data_ptr_q < data_end || !tile_req_done_q[data_tile_q])
  `SGR_ASSERT(write_into_own_tile, fill_write |-> tile_state_q[fill_q] != TileFull)
  `SGR_ASSERT(one_fill_write, !(write && block_write))
  `SGR_ASSERT(
      fill_same_frame,
      fill_write && tile_state_q[fill_q] == TileFilling |-> tile_tag_q[fill_q].frame == fill_frame && tile_tag_q[fill_q].slot == fill_slot && tile_tag_q[fill_q].number == fill_number && tile_tag_q[fill_q].compress == block_write)
  `SGR_ASSERT(read_only_full, rd_fire |-> tile_state_q[rd_tile_q] == TileFull)
  `SGR_ASSERT(request_full_tile, req_accept |-> tile_state_q[req_tile_q] == TileFull)
  `SGR_ASSERT(in_stable, in_valid_i && !in_ready_o |=> in_valid_i)
  `SGR_ASSERT_KNOWN(req_valid_known, wr_req_valid_o)
  `SGR_ASSERT_KNOWN(in_ready_known, in_ready_o)
  `SGR_ASSERT(abort_of_live_frame, abort_q |-> abort_frame_q == live_frame[abort_slot_q])
  for (genvar t = 0; t < 2; t++) begin : g_check_tile
    `SGR_ASSERT(tile_of_live_frame,
                tile_state_q[t] != TileEmpty && !tile_abort_q[t] |-> tile_tag_q[t].frame == live_frame[tile_tag_q[t].slot] && !live_aborted[tile_tag_q[t].slot])
  end
  `SGR_ASSERT(zero_strobe_only_aborted,
              wr_data_pop_i && wr_strb_o == '0 |-> tile_abort_q[data_tile_q] || data_abort_now)
  `SGR_COVER(abort_full_tile, abort_q && tile_state_q != {TileEmpty, TileEmpty})
  `SGR_COVER(abort_in_burst, wr_data_pop_i && data_abort_now && data_ptr_q[BEAT_W-1:0] != '0)
  `SGR_COVER(abort_drops_block, block_valid && block_discard)
  `SGR_COVER(raw_waits_for_blocks, beat_valid && !compress && fill_room && stage_busy)

endmodule
