module fv_cube_writer
  import sgr_pkg::*;
#(
  localparam int unsigned TILE_W     = $clog2(TILE_CHIRPS),
  localparam int unsigned TILE_NUM_W = CHIRP_W - TILE_W
) (
  input logic                       clk_i,
  input logic                       rst_ni,
  input frame_ctx_t  [         1:0] ctx_i,
  input logic                       in_valid_i,
  input logic                       chirp_end_i,           // beat closes its chirp
  input logic                       frame_slot_i,          // slot of a starting frame
  input logic        [  PAIR_W-1:0] pair_i,
  input logic        [ RANGE_W-1:0] bin_i,
  input cplx_t       [         1:0] sample_i,
  input err_flags_t                 err_i,
  input logic                       wr_req_ready_i,
  input logic                       wr_data_pop_i,
  input logic                       wr_done_i,
  input logic                       wr_err_i,
  input ecc_inject_t                ecc_inject_i,
  input logic                       buffer_ready_i,
  input logic                       buffer_head_valid_i,
  input logic                       buffer_head_tile_i,
  input logic                       buffer_arrive_i,
  input logic                       buffer_arrive_tile_i,
  input logic                       buffer_double_i,
  input logic        [TILE_NUM_W:0] pick_tile_i,           // symbolic cube location
  input logic        [ RANGE_W-1:0] pick_bin_i
);

  localparam int unsigned VCH_BYTES = NUM_VCH * 4;
  localparam int unsigned RX_BYTES = NUM_RX * 4;  // row of a DDM plane
  localparam int unsigned BLOCK_TILE_W = TILE_W + 1;  // compressed tile of 128 / NUM_RX chirps
  localparam int unsigned BLOCK_CHIRPS = BFP_CHANNELS / NUM_RX;
  localparam int unsigned STAGE_LATENCY = 2 + BFP_ENC_LATENCY;
`ifdef FV_SMALL_PROFILE
  localparam int unsigned N_LOG2_MIN = 1;
  localparam int unsigned L_LOG2_MIN = 2;
`else
  localparam int unsigned N_LOG2_MIN = 7;
  localparam int unsigned L_LOG2_MIN = 5;
`endif

  logic       in_ready;
  bin_beat_t  in_beat;
  logic       wr_req_valid;
  wr_req_t    wr_req;
  beat_t      wr_data;
  strb_t      wr_strb;
  logic       front_done;
  logic       front_done_slot;
  logic       abort_done;
  logic       abort_done_slot;
  logic       err_valid;
  logic       err_slot;
  err_flags_t err_flags;
  ecc_event_t ecc_event;

  sgr_cube_writer u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ctx_i            (ctx_i),
    .in_valid_i       (in_valid_i),
    .in_ready_o       (in_ready),
    .in_i             (in_beat),
    .grant_i          (1'b0),
    .grant_slot_i     (1'b0),
    .abort_i          (1'b0),
    .abort_slot_i     (1'b0),
    .abort_frame_i    ('0),
    .wr_req_valid_o   (wr_req_valid),
    .wr_req_ready_i   (wr_req_ready_i),
    .wr_req_o         (wr_req),
    .wr_data_o        (wr_data),
    .wr_strb_o        (wr_strb),
    .wr_data_pop_i    (wr_data_pop_i),
    .wr_done_i        (wr_done_i),
    .wr_err_i         (wr_err_i),
    .front_done_o     (front_done),
    .front_done_slot_o(front_done_slot),
    .abort_done_o     (abort_done),
    .abort_done_slot_o(abort_done_slot),
    .err_valid_o      (err_valid),
    .err_slot_o       (err_slot),
    .err_flags_o      (err_flags),
    .ecc_inject_i     (ecc_inject_i),
    .ecc_event_o      (ecc_event)
  );

  logic                past_valid_q = 1'b0;
  logic [TILE_NUM_W:0] pick_tile_q;
  logic [ RANGE_W-1:0] pick_bin_q;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
    pick_tile_q  <= pick_tile_i;
    pick_bin_q   <= pick_bin_i;
  end

  // FRAME SHAPE PER SLOT
  // A compressed tile holds twice the chirps and a compressed plane half the
  // bytes. The mode is free per slot, and a DDM frame has one chirp per loop.
  logic  [1:0][   CHIRP_W:0] chirps;  // 12 L chirps, L in DDM
  logic  [1:0][TILE_NUM_W:0] tiles;
  logic  [1:0][   RANGE_W:0] range_bins;
  addr_t [1:0]               plane_bytes;
  logic  [1:0]               compress;
  logic  [1:0]               ddm;

  for (genvar s = 0; s < 2; s++) begin : g_shape
    assign compress[s] = ctx_i[s].prof.compress;
    assign ddm[s] = ctx_i[s].prof.mimo == MIMO_DDM;
`ifdef FV_SMALL_PROFILE
    assign chirps[s] = (CHIRP_W + 1)'(TILE_CHIRPS << 32'(compress[s])) <<
        (ctx_i[s].prof.l_log2 - NLOG2_W'(L_LOG2_MIN));
`else
    assign chirps[s] = (CHIRP_W + 1)'(ddm[s] ? 1 : NUM_TX) << ctx_i[s].prof.l_log2;
`endif
    assign tiles[s] = (TILE_NUM_W + 1)'(chirps[s] >> (TILE_W + 32'(compress[s])));
    assign range_bins[s] = (RANGE_W + 1)'(1) << ctx_i[s].prof.n_log2;
    assign plane_bytes[s] = (addr_t'(ddm[s] ? RX_BYTES : VCH_BYTES) << ctx_i[s].prof.l_log2) >>
        compress[s];
  end

  // INPUT STREAM
  // Frames arrive one after another, with chirps in order. A frame takes a
  // slot only after the previous frame of that slot is done.
  logic                     arriving_q;
  logic                     arrive_slot_q;
  logic       [FRAME_W-1:0] frame_q;
  logic       [CHIRP_W-1:0] chirp_q;
  logic       [        1:0] busy_q;
  frame_ctx_t [        1:0] ctx_q;
  logic                     beat_slot;
  logic       [CHIRP_W-1:0] beat_chirp;
  logic                     beat_last_chirp;
  logic                     in_accept;

  assign beat_slot = arriving_q ? arrive_slot_q : frame_slot_i;
  assign beat_chirp = arriving_q ? chirp_q : '0;
  assign beat_last_chirp = (CHIRP_W + 1)'(beat_chirp) == chirps[beat_slot] - 1'b1;
  assign in_accept = in_valid_i && in_ready;

  always_comb begin
    in_beat = '0;
    in_beat.desc.frame = arriving_q ? frame_q : frame_q + 1'b1;
    in_beat.desc.slot = beat_slot;
    in_beat.desc.chirp = beat_chirp;
    in_beat.desc.n_log2 = ctx_i[beat_slot].prof.n_log2;
    in_beat.desc.last_chirp = beat_last_chirp;
    in_beat.desc.err = err_i;
    in_beat.pair = pair_i;
    in_beat.bin = bin_i;
    in_beat.last = chirp_end_i;
    in_beat.sample = sample_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arriving_q <= 1'b0;
      arrive_slot_q <= 1'b0;
      frame_q <= '0;
      chirp_q <= '0;
      busy_q <= '0;
      ctx_q <= '0;
    end else begin
      ctx_q <= ctx_i;
      if (front_done) begin
        busy_q[front_done_slot] <= 1'b0;
      end
      if (in_accept) begin
        if (!arriving_q) begin
          arriving_q <= 1'b1;
          arrive_slot_q <= frame_slot_i;
          frame_q <= frame_q + 1'b1;
          busy_q[frame_slot_i] <= 1'b1;
        end
        chirp_q <= beat_chirp + CHIRP_W'(chirp_end_i);
        if (chirp_end_i && beat_last_chirp) begin
          arriving_q <= 1'b0;
        end
      end
    end
  end

  // MEMORY PORT
  // Beats are popped only for accepted bursts, and a B response comes only
  // for a burst whose last beat has been popped.
  logic [9:0] beats_owed_q;
  logic [2:0] beat_q;
  logic [6:0] sent_q;
  logic       req_accept;

  assign req_accept = wr_req_valid && wr_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_owed_q <= '0;
      beat_q <= '0;
      sent_q <= '0;
    end else begin
      beats_owed_q <= beats_owed_q + (req_accept ? 10'd8 : 10'd0) - 10'(wr_data_pop_i);
      beat_q <= beat_q + 3'(wr_data_pop_i);
      sent_q <= sent_q + 7'(wr_data_pop_i && beat_q == 3'd7) - 7'(wr_done_i);
    end
  end

  // B RESPONSES STILL OWED PER SLOT
  // B responses of the cube writer's ID return in order, so a slot's bursts
  // are all done once as many responses have come as were outstanding when
  // its last burst was accepted.
  logic [6:0] outstanding_q;
  logic [1:0][6:0] responses_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      responses_owed_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + 7'(req_accept) - 7'(wr_done_i);
      for (int s = 0; s < 2; s++) begin
        if (wr_done_i && responses_owed_q[s] != '0) begin
          responses_owed_q[s] <= responses_owed_q[s] - 1'b1;
        end
      end
      if (req_accept) begin
        responses_owed_q[u_dut.req_slot] <= outstanding_q + 1'b1 - 7'(wr_done_i);
      end
    end
  end

  // ASSUMPTIONS
  always_comb begin
    assume (rst_ni == past_valid_q);
    if (past_valid_q) begin
      assume (pick_tile_i == pick_tile_q && pick_bin_i == pick_bin_q);
    end
    if (rst_ni) begin
      for (int s = 0; s < 2; s++) begin
        assume (ctx_i[s].prof.n_log2 >= NLOG2_W'(N_LOG2_MIN));
        assume (ctx_i[s].prof.n_log2 <= NLOG2_W'(RANGE_W));
        assume (ctx_i[s].prof.l_log2 >= NLOG2_W'(L_LOG2_MIN));
        assume (ctx_i[s].prof.l_log2 <= NLOG2_W'($clog2(LOOPS_MAX)));
        if (busy_q[s]) begin
          assume (ctx_i[s] == ctx_q[s]);
        end
      end
      // Control grants a frame its slot and context well ahead of its first beat
      if (in_valid_i && !arriving_q) begin
        assume (!busy_q[frame_slot_i]);
        assume (ctx_i[frame_slot_i].frame == frame_q + 1'b1);
        assume (ctx_q[frame_slot_i].frame == frame_q + 1'b1);
      end
      // The range FFT closes every chirp with its last channel pair
      if (in_valid_i && chirp_end_i && compress[beat_slot]) begin
        assume (pair_i == PAIR_W'(NUM_PAIRS - 1));
      end
      if (wr_data_pop_i) begin
        assume (beats_owed_q != '0);
      end
      if (wr_done_i) begin
        assume (sent_q != '0);
      end
    end
  end

  // BURSTS AT THE PICKED LOCATION
  logic                       req_slot;
  logic [TILE_NUM_W-1:0]      req_tile;
  logic [     RANGE_W:0]      req_bin;
  logic [           1:0]      hit;
  logic [           1:0][1:0] count_q;
  logic [           1:0]      expect_once;

  assign req_slot = u_dut.req_slot;
  assign req_tile = u_dut.tile_tag_q[u_dut.req_tile_q].number;
  assign req_bin  = u_dut.tile_req_count_q[u_dut.req_tile_q];

  for (genvar s = 0; s < 2; s++) begin : g_count
    assign hit[s] = req_accept && req_slot == s[0] &&
        (TILE_NUM_W + 1)'(req_tile) == pick_tile_i && req_bin == (RANGE_W + 1)'(pick_bin_i);
    assign expect_once[s] = pick_tile_i < tiles[s] && (RANGE_W + 1)'(pick_bin_i) < range_bins[s];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (hit[s] && count_q[s] != 2'd3) begin
          count_q[s] <= count_q[s] + 1'b1;
        end
      end
      if (front_done) begin
        count_q[front_done_slot] <= '0;
      end
    end
  end

  // TILES REQUESTED PER SLOT
  logic [1:0][TILE_NUM_W:0] requested_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requested_q <= '0;
    end else begin
      if (req_accept && u_dut.req_last) begin
        requested_q[req_slot] <= requested_q[req_slot] + 1'b1;
      end
      if (in_accept && !arriving_q) begin
        requested_q[frame_slot_i] <= '0;
      end
    end
  end

  // BLOCKS IN FLIGHT
  // The blocks in the staging pipeline all belong to one compressed tile, and
  // a block that completes it is the youngest, because the last pair of a
  // block waits while a completing block is in flight.
  typedef struct packed {
    logic               slot;
    logic [FRAME_W-1:0] frame;
    logic [CHIRP_W-1:0] chirp;
    logic [NLOG2_W-1:0] n_log2;
    logic               last_chirp;
    logic [RANGE_W-1:0] bin;
    logic               complete;
  } block_tag_t;  // as in the cube writer

  logic                           flight;
  logic                           flight_done;
  logic                           flight_slot_q;
  logic       [   TILE_NUM_W-1:0] flight_tile_q;
  block_tag_t [STAGE_LATENCY-1:0] stage_tag;
  logic       [              1:0] flight_owed;  // completing block of the slot in flight

  assign flight = u_dut.stage_busy;
  assign flight_done = u_dut.stage_completing;

  for (genvar k = 0; k < STAGE_LATENCY; k++) begin : g_stage_tag
    assign stage_tag[k] = u_dut.u_stage.tag_q[k];
  end

  for (genvar s = 0; s < 2; s++) begin : g_owed
    assign flight_owed[s] = flight_done && flight_slot_q == s[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_slot_q <= 1'b0;
      flight_tile_q <= '0;
    end else if (u_dut.u_stage.read) begin
      flight_slot_q <= beat_slot;
      flight_tile_q <= TILE_NUM_W'(beat_chirp >> BLOCK_TILE_W);
    end
  end

  // INDUCTION INVARIANTS
  // These tie the tile records to the input position, to the blocks in
  // flight and to the bursts already counted, so that k-induction closes.
  logic                              req_open;  // request tile holds bursts still to issue
  logic [         1:0]               tile_open;
  logic [         1:0][   RANGE_W:0] tile_bins;
  logic [         1:0][         1:0] count_expect;
  logic [         1:0][TILE_NUM_W:0] done_tiles;  // tiles of the frame full or requested
  logic [TILE_NUM_W:0]               arrive_tile;
  logic                              arrive_compress;

  assign req_open = tile_open[u_dut.req_tile_q];
  assign arrive_compress = compress[arrive_slot_q];
  assign arrive_tile = (TILE_NUM_W + 1)'(chirp_q >> (TILE_W + 32'(arrive_compress)));

  for (genvar t = 0; t < 2; t++) begin : g_tile
    assign tile_open[t] = u_dut.tile_state_q[t] == 2'd2 && !u_dut.tile_req_done_q[t];
    assign tile_bins[t] = (RANGE_W + 1)'(1) << u_dut.tile_tag_q[t].n_log2;
  end

  for (genvar s = 0; s < 2; s++) begin : g_expect
    assign count_expect[s] = 2'(requested_q[s] > pick_tile_i && (RANGE_W + 1)'(pick_bin_i) < range_bins[s]) +
        2'(req_open && u_dut.tile_tag_q[u_dut.req_tile_q].slot == s[0] &&
           requested_q[s] == pick_tile_i &&
           (RANGE_W + 1)'(pick_bin_i) < u_dut.tile_req_count_q[u_dut.req_tile_q]);
    assign done_tiles[s] = requested_q[s] +
        (TILE_NUM_W + 1)'(tile_open[0] && u_dut.tile_tag_q[0].slot == s[0]) +
        (TILE_NUM_W + 1)'(tile_open[1] && u_dut.tile_tag_q[1].slot == s[0]);
  end

  always_comb begin
    if (rst_ni && past_valid_q) begin
      assert (u_dut.tile_abort_q == '0 && u_dut.u_frames.live_aborted_q == '0 && u_dut.u_frames.abort_pend_q == '0);
      assert (u_dut.u_frames.live_frame_q[0] == ctx_q[0].frame && u_dut.u_frames.live_frame_q[1] == ctx_q[1].frame);
      assert (u_dut.tile_state_q[0] != 2'd3 && u_dut.tile_state_q[1] != 2'd3);
      if (!arriving_q && !flight) begin
        assert (u_dut.tile_state_q[u_dut.fill_q] != 2'd1);
      end
      if (arriving_q && !arrive_compress && u_dut.tile_state_q[u_dut.fill_q] != 2'd1) begin
        assert (chirp_q[TILE_W-1:0] == '0);
      end
      for (int s = 0; s < 2; s++) begin
        if (busy_q[s]) begin
          assert (count_q[s] == count_expect[s]);
        end else begin
          assert (count_q[s] == '0 && u_dut.u_frames.issued_q[s] == 1'b0);
        end
        if (u_dut.u_frames.issued_q[s]) begin
          assert (requested_q[s] == tiles[s]);
          assert (!(arriving_q && arrive_slot_q == s[0]));
          assert (!flight_owed[s]);
        end
        if (busy_q[s] && !(arriving_q && arrive_slot_q == s[0])) begin
          assert (tiles[s] == done_tiles[s] + (TILE_NUM_W + 1)'(flight_owed[s]));
          assert (u_dut.u_frames.issued_q[s] || front_done && front_done_slot == s[0] ||
                  requested_q[s] < tiles[s]);
        end
      end
      assert (outstanding_q == 7'(u_dut.out_total));
      assert (13'(outstanding_q) * 13'd8 == 13'(beats_owed_q) + 13'(beat_q) + 13'(sent_q) * 13'd8);
      assert (outstanding_q <= 7'd32);
      assert (!u_dut.req_hold_q || outstanding_q < 7'd32);
      if (req_open && u_dut.tile_state_q[!u_dut.req_tile_q] != 2'd0 &&
          !u_dut.tile_req_done_q[!u_dut.req_tile_q] &&
          u_dut.tile_tag_q[!u_dut.req_tile_q].slot != u_dut.tile_tag_q[u_dut.req_tile_q].slot) begin
        assert (u_dut.tile_tag_q[u_dut.req_tile_q].last);
      end
      for (int s = 0; s < 2; s++) begin
        if (u_dut.u_frames.out_q[s] != '0) begin
          assert (busy_q[s]);
        end
        if (req_open && u_dut.tile_tag_q[u_dut.req_tile_q].slot != s[0] && u_dut.u_frames.out_q[s] != '0) begin
          assert (u_dut.u_frames.issued_q[s]);
        end
        if (u_dut.u_frames.out_q[s] == '0) begin
          assert (responses_owed_q[s] == '0);
        end else if (u_dut.u_frames.out_q[!s] != '0 && u_dut.u_frames.older_slot_q != s[0]) begin
          assert (responses_owed_q[s] == outstanding_q);
        end else begin
          assert (responses_owed_q[s] == 7'(u_dut.u_frames.out_q[s]));
        end
      end
      if (u_dut.u_frames.out_q[0] != '0 && u_dut.u_frames.out_q[1] != '0) begin
        assert (u_dut.u_frames.issued_q[u_dut.u_frames.older_slot_q]);
        assert (!tile_open[0] || u_dut.tile_tag_q[0].slot != u_dut.u_frames.older_slot_q);
        assert (!tile_open[1] || u_dut.tile_tag_q[1].slot != u_dut.u_frames.older_slot_q);
      end
      if (front_done) begin
        assert (busy_q[front_done_slot] && requested_q[front_done_slot] == tiles[front_done_slot]);
        assert (!u_dut.u_frames.issued_q[front_done_slot]);
      end
      for (int t = 0; t < 2; t++) begin
        if (tile_open[t] || u_dut.tile_state_q[t] == 2'd1) begin
          assert (busy_q[u_dut.tile_tag_q[t].slot]);
          assert (u_dut.tile_tag_q[t].n_log2 == ctx_q[u_dut.tile_tag_q[t].slot].prof.n_log2);
          assert (u_dut.tile_tag_q[t].compress == compress[u_dut.tile_tag_q[t].slot]);
          assert (!u_dut.u_frames.issued_q[u_dut.tile_tag_q[t].slot] || !tile_open[t]);
        end
        if (u_dut.tile_state_q[t] == 2'd1) begin
          assert (t[0] == u_dut.fill_q);
          assert (u_dut.tile_req_count_q[t] == '0 && !u_dut.tile_req_done_q[t]);
          assert ((TILE_NUM_W + 1)'(u_dut.tile_tag_q[t].number) == done_tiles[u_dut.tile_tag_q[t].slot]);
          if (flight) begin
            assert (u_dut.tile_tag_q[t].slot == flight_slot_q);
            assert (u_dut.tile_tag_q[t].number == flight_tile_q);
          end else begin
            assert (arriving_q && u_dut.tile_tag_q[t].slot == arrive_slot_q);
            assert ((TILE_NUM_W + 1)'(u_dut.tile_tag_q[t].number) == arrive_tile);
          end
        end
        if (tile_open[t]) begin
          assert (u_dut.tile_tag_q[t].last ==
                  ((TILE_NUM_W + 1)'(u_dut.tile_tag_q[t].number) == tiles[u_dut.tile_tag_q[t].slot] - 1'b1));
          assert ((TILE_NUM_W + 1)'(u_dut.tile_tag_q[t].number) < tiles[u_dut.tile_tag_q[t].slot]);
          assert (u_dut.tile_req_count_q[t] < tile_bins[t]);
        end
        if (tile_open[t] && t[0] == u_dut.req_tile_q) begin
          assert ((TILE_NUM_W + 1)'(u_dut.tile_tag_q[t].number) == requested_q[u_dut.tile_tag_q[t].slot]);
        end
        if (tile_open[t] && t[0] != u_dut.req_tile_q) begin
          assert (u_dut.tile_req_count_q[t] == '0);
          assert ((TILE_NUM_W + 1)'(u_dut.tile_tag_q[t].number) ==
                  requested_q[u_dut.tile_tag_q[t].slot] +
                  (TILE_NUM_W + 1)'(req_open && u_dut.tile_tag_q[u_dut.req_tile_q].slot == u_dut.tile_tag_q[t].slot));
        end
        if (tile_open[t] && t[0] != u_dut.req_tile_q && req_open) begin
          assert (t[0] != u_dut.fill_q || u_dut.tile_state_q[u_dut.fill_q] == 2'd2);
        end
        if (u_dut.tile_state_q[t] == 2'd2 && !u_dut.tile_req_done_q[t] && t[0] != u_dut.req_tile_q) begin
          assert (tile_open[!t[0]] || u_dut.tile_state_q[!t[0]] != 2'd2);
        end
      end
      if (arriving_q) begin
        assert (busy_q[arrive_slot_q]);
        assert (ctx_q[arrive_slot_q].frame == frame_q);
        assert ((CHIRP_W + 1)'(chirp_q) < chirps[arrive_slot_q]);
        assert (arrive_tile == done_tiles[arrive_slot_q] + (TILE_NUM_W + 1)'(flight_owed[arrive_slot_q]));
      end
      if (flight) begin
        assert (busy_q[flight_slot_q] && compress[flight_slot_q]);
        assert ((TILE_NUM_W + 1)'(flight_tile_q) == done_tiles[flight_slot_q]);
        assert ((TILE_NUM_W + 1)'(flight_tile_q) < tiles[flight_slot_q]);
        assert (u_dut.tile_state_q[u_dut.fill_q] != 2'd2);
        assert (!(arriving_q && !arrive_compress));
        if (!flight_done) begin
          assert (arriving_q && arrive_slot_q == flight_slot_q);
        end
        if (arriving_q && arrive_slot_q != flight_slot_q) begin
          assert ((CHIRP_W + 1)'(chirp_q) < (CHIRP_W + 1)'(BLOCK_CHIRPS));
          assert (requested_q[arrive_slot_q] == '0 && u_dut.u_frames.out_q[arrive_slot_q] == '0);
        end
      end
      for (int k = 0; k < STAGE_LATENCY; k++) begin
        if (u_dut.u_stage.valid_q[k]) begin
          assert (stage_tag[k].slot == flight_slot_q);
          assert (TILE_NUM_W'(stage_tag[k].chirp >> BLOCK_TILE_W) == flight_tile_q);
          assert (stage_tag[k].n_log2 == ctx_q[flight_slot_q].prof.n_log2);
          assert (stage_tag[k].frame == ctx_q[flight_slot_q].frame);
          assert (stage_tag[k].complete == u_dut.u_stage.complete_q[k]);
        end
        if (u_dut.u_stage.complete_q[k]) begin
          assert (u_dut.u_stage.valid_q[k]);
          assert (stage_tag[k].chirp[BLOCK_TILE_W-1:0] == '1);
          assert (stage_tag[k].last_chirp == ((TILE_NUM_W + 1)'(flight_tile_q) == tiles[flight_slot_q] - 1'b1));
          for (int j = 0; j < k; j++) begin
            assert (!u_dut.u_stage.valid_q[j]);
          end
        end
      end
      if (u_dut.tile_state_q[u_dut.req_tile_q] inside {2'd0, 2'd1}) begin
        assert (u_dut.fill_q == u_dut.req_tile_q);
      end
      if (u_dut.tile_state_q[u_dut.req_tile_q] == 2'd2 && u_dut.tile_req_done_q[u_dut.req_tile_q]) begin
        assert (u_dut.tile_state_q[!u_dut.req_tile_q] == 2'd2 && u_dut.tile_req_done_q[!u_dut.req_tile_q]);
      end
      if (u_dut.tile_state_q[u_dut.fill_q] == 2'd2) begin
        assert (u_dut.tile_state_q[!u_dut.fill_q] == 2'd2);
        assert (u_dut.data_tile_q == u_dut.fill_q);
        assert (!tile_open[u_dut.fill_q] || u_dut.req_tile_q == u_dut.fill_q);
        assert (!u_dut.tile_req_done_q[!u_dut.fill_q] || u_dut.tile_req_done_q[u_dut.fill_q]);
        assert (!u_dut.tile_req_done_q[!u_dut.fill_q] || u_dut.req_tile_q == u_dut.fill_q);
      end
      if (u_dut.tile_state_q[!u_dut.fill_q] != 2'd2) begin
        assert (u_dut.data_tile_q == u_dut.fill_q && u_dut.req_tile_q == u_dut.fill_q);
      end
      if (u_dut.tile_state_q[!u_dut.fill_q] == 2'd2 && u_dut.tile_state_q[u_dut.fill_q] != 2'd2) begin
        assert (u_dut.data_tile_q == !u_dut.fill_q);
        assert (!tile_open[!u_dut.fill_q] || u_dut.req_tile_q == !u_dut.fill_q);
      end
      if (u_dut.req_hold_q || u_dut.addr_ok_q) begin
        assert (req_open);
      end
      if (!tile_open[u_dut.req_tile_q]) begin
        assert (!tile_open[!u_dut.req_tile_q]);
      end
    end
  end

  // PROPERTIES
  addr_t burst_addr;
  addr_t [1:0] pick_addr;

  for (genvar s = 0; s < 2; s++) begin : g_pick_addr
    assign pick_addr[s] = ctx_i[s].cube_base + (addr_t'(pick_tile_i) << 8) +
        addr_t'(pick_bin_i) * plane_bytes[s];
  end

  assign burst_addr = ctx_i[req_slot].cube_base + (addr_t'(req_tile) << 8) +
      addr_t'(req_bin) * plane_bytes[req_slot];

  always_comb begin
    if (rst_ni && past_valid_q) begin
`ifndef FV_ADDRESS_TASK
      for (int s = 0; s < 2; s++) begin
        assert (count_q[s] <= 2'd1);
      end
      if (front_done) begin
        assert (responses_owed_q[front_done_slot] == '0);
        assert (count_q[front_done_slot] == 2'(expect_once[front_done_slot]));
        assert (count_q[!front_done_slot] <= 2'd1);
      end
      if (req_accept) begin
        assert (busy_q[req_slot]);
        assert ((TILE_NUM_W + 1)'(req_tile) < tiles[req_slot]);
        assert (req_bin < range_bins[req_slot]);
      end
`else
      if (u_dut.addr_ok_q) begin
        assert (u_dut.plane_bytes_q == plane_bytes[req_slot]);
        assert (u_dut.req_addr_q == burst_addr);
      end
      if (req_accept) begin
        assert (wr_req.len == BURST_LEN_W'(7));
        assert (wr_req.addr == burst_addr);
      end
      if (req_accept && pick_tile_i < tiles[req_slot] &&
          (RANGE_W + 1)'(pick_bin_i) < range_bins[req_slot]) begin
        assert ((wr_req.addr == pick_addr[req_slot]) ==
                ((TILE_NUM_W + 1)'(req_tile) == pick_tile_i && req_bin == (RANGE_W + 1)'(pick_bin_i)));
      end
`endif
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_ni && past_valid_q) begin
      cover (front_done && expect_once[front_done_slot] && count_q[front_done_slot] == 2'd1);
      cover (front_done && busy_q == 2'b11);
      cover (u_dut.block_write && u_dut.tile_complete);
    end
  end

endmodule
