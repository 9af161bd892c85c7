module fv_doppler
  import sgr_pkg::*;
#(
  localparam int unsigned BUF_W        = 2,
  localparam int unsigned BEAT_W       = $clog2(LOOPS_MAX * NUM_VCH / 8),
  localparam int unsigned BURST_BYTES  = MAX_BURST * AXI_DATA_W / 8,
  localparam int unsigned PLANE_BURSTS = (NUM_VCH / 8) * LOOPS_MIN / MAX_BURST,
  localparam int unsigned PLANE_BYTES  = PLANE_BURSTS * BURST_BYTES,
  localparam int unsigned RUN_BURSTS   = DDM_RUN_PLANES * NUM_RX * LOOPS_MIN / 8 / MAX_BURST,
  localparam int unsigned K_W          = 13,
  localparam int unsigned WIDE_W       = AXI_ADDR_W + 1
) (
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic                   frame_valid_i,
  input logic                   frame_slot_i,
  input addr_t [           1:0] cube_base_i,
  input logic  [           1:0] n_large_i,        // N = 256, else 128
  input logic  [           1:0] compress_i,
  input logic  [           1:0] ddm_i,            // DDM runs of eight planes, M = 4
  input logic                   rd_req_ready_i,
  input logic                   rd_resp_valid_i,
  input logic  [     BUF_W-1:0] rd_resp_buf_i,
  input logic                   compute_ready_i,
  input logic                   compute_done_i,
  input logic                   compute_idle_i,
  input logic  [           1:0] half_free_i,
  input logic                   release_i,
  input logic                   plane_done_i,
  input logic                   row_done_i,
  input logic                   row_slot_i,
  input logic                   pick_slot_i,      // symbolic cube address
  input logic  [AXI_ADDR_W-1:0] pick_offset_i
);

  // CONTEXT
  // Every slot runs L = 32, N of 128 or 256, raw or compressed, TDM or DDM.
  // Only the cube base and the sizes reach the parts left in the engine. A job
  // is a plane in TDM and a run of eight planes in DDM, and the counts below
  // are of jobs but for planes.
  frame_ctx_t [1:0] ctx;
  logic [1:0][RANGE_W:0] planes;
  logic [1:0][RANGE_W:0] jobs;
  logic [1:0][RANGE_W:0] step;  // planes per job
  logic [1:0][K_W-1:0] plane_bursts;  // bursts of a job
  logic [1:0][WIDE_W-1:0] plane_bytes;  // bytes of a job
  logic [1:0][WIDE_W-1:0] unit_bytes;  // bytes of a plane
  logic [1:0][K_W-1:0] total;  // bursts of a cube
  logic [1:0][WIDE_W-1:0] base;
  logic [1:0][WIDE_W-1:0] limit;

  always_comb begin
    ctx = '0;
    for (int s = 0; s < 2; s++) begin
      ctx[s].cube_base = cube_base_i[s];
      ctx[s].prof.n_log2 = n_large_i[s] ? 4'd8 : 4'd7;
      ctx[s].prof.l_log2 = 4'd5;
      ctx[s].prof.compress = compress_i[s];
      ctx[s].prof.mimo = ddm_i[s] ? MIMO_DDM : MIMO_TDM;
      ctx[s].prof.ddm_bands = 3'd2;
      planes[s] = n_large_i[s] ? (RANGE_W + 1)'(256) : (RANGE_W + 1)'(128);
      step[s] = ddm_i[s] ? (RANGE_W + 1)'(DDM_RUN_PLANES) : (RANGE_W + 1)'(1);
      jobs[s] = ddm_i[s] ? planes[s] >> $clog2(DDM_RUN_PLANES) : planes[s];
      if (ddm_i[s]) begin
        plane_bursts[s] = K_W'(compress_i[s] ? RUN_BURSTS / 2 : RUN_BURSTS);
      end else begin
        plane_bursts[s] = K_W'(compress_i[s] ? PLANE_BURSTS / 2 : PLANE_BURSTS);
      end
      plane_bytes[s] = WIDE_W'(plane_bursts[s]) * WIDE_W'(BURST_BYTES);
      unit_bytes[s] = ddm_i[s] ? plane_bytes[s] >> $clog2(DDM_RUN_PLANES) : plane_bytes[s];
      total[s] = K_W'(jobs[s]) * plane_bursts[s];
      base[s] = WIDE_W'(cube_base_i[s]);
      limit[s] = base[s] + WIDE_W'(jobs[s]) * plane_bytes[s];
    end
  end

  // ENGINE
  // The compute lanes, power unit, plane buffers and writer are replaced by
  // the cut modules beside this file, so no plane data is kept and write-back
  // is seen where a plane buffer is handed to the writer. The writer's own
  // bursts are checked by the bound assertions of the Doppler unit tests.
  logic                 frame_ready;
  logic                 rd_req_valid;
  rd_req_t              rd_req;
  rd_resp_t             rd_resp;
  logic                 wm_valid;
  logic                 wm_slot;
  logic     [RANGE_W:0] wm_count;

  always_comb begin
    rd_resp = '0;
    rd_resp.dest = DEST_W'({rd_resp_buf_i, BEAT_W'(0)});
  end

  sgr_doppler u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ctx_i          (ctx),
    .frame_valid_i  (frame_valid_i),
    .frame_ready_o  (frame_ready),
    .frame_slot_i   (frame_slot_i),
    .rd_req_valid_o (rd_req_valid),
    .rd_req_ready_i (rd_req_ready_i),
    .rd_req_o       (rd_req),
    .rd_resp_valid_i(rd_resp_valid_i),
    .rd_resp_i      (rd_resp),
    .wr_req_valid_o (),
    .wr_req_ready_i (1'b0),
    .wr_req_o       (),
    .wr_data_o      (),
    .wr_strb_o      (),
    .wr_data_pop_i  (1'b0),
    .wr_done_i      (1'b0),
    .wr_err_i       (1'b0),
    .dwin_rd_en_o   (),
    .dwin_bank_o    (),
    .dwin_addr_o    (),
    .dwin_data_i    ('0),
    .pow_valid_o    (),
    .pow_ready_i    (1'b1),
    .pow_o          (),
    .wm_valid_o     (wm_valid),
    .wm_slot_o      (wm_slot),
    .wm_count_o     (wm_count),
    .err_valid_o    (),
    .err_slot_o     (),
    .err_flags_o    (),
    .ecc_inject_i   ('0),
    .ecc_event_o    ()
  );

  logic past_valid_q = 1'b0;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
  end

  // EVENTS
  // Write-back is seen where the engine hands a plane buffer to its writer.
  logic frame_fire;
  logic rd_fire;
  logic wb_fire;
  logic wb_slot;
  logic [WIDE_W-1:0] rd_addr;
  logic [WIDE_W-1:0] wb_addr;
  logic [1:0] rd_in;
  logic [1:0] wb_in;
  logic [1:0] finish;  // watermark reaches N

  assign frame_fire = frame_valid_i && frame_ready;
  assign rd_fire = rd_req_valid && rd_req_ready_i;
  assign wb_fire = u_dut.wb_fire;
  assign wb_slot = u_dut.desc_q[u_dut.wb_ptr_q].slot;
  assign rd_addr = WIDE_W'(rd_req.addr);
  assign wb_addr = WIDE_W'(u_dut.desc_q[u_dut.wb_ptr_q].plane_addr);

  for (genvar s = 0; s < 2; s++) begin : g_event
    assign rd_in[s]  = rd_addr >= base[s] && rd_addr < limit[s];
    assign wb_in[s]  = wb_addr >= base[s] && wb_addr < limit[s];
    assign finish[s] = wm_valid && wm_slot == 1'(s) && wm_count == planes[s];
  end

  // SLOTS HELD BY THE ENGINE
  logic [1:0] held_q;
  logic [1:0][K_W-1:0] read_q;  // read bursts of the frame
  logic [1:0][RANGE_W:0] handed_q;  // planes handed to the writer

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q   <= '0;
      read_q   <= '0;
      handed_q <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (finish[s]) begin
          held_q[s] <= 1'b0;
        end
        if (rd_fire && rd_in[s]) begin
          read_q[s] <= read_q[s] + 1'b1;
        end
        if (wb_fire && wb_in[s]) begin
          handed_q[s] <= handed_q[s] + 1'b1;
        end
        if (frame_fire && frame_slot_i == 1'(s)) begin
          held_q[s]   <= 1'b1;
          read_q[s]   <= '0;
          handed_q[s] <= '0;
        end
      end
    end
  end

  // SYMBOLIC ADDRESS
  logic              pick_slot_q;
  logic [WIDE_W-1:0] pick_offset_q;
  logic [WIDE_W-1:0] pick;
  logic [       1:0] pick_reads_q;
  logic [       1:0] pick_writes_q;
  logic              pick_read;
  logic              pick_write;

  always_ff @(posedge clk_i) begin
    pick_slot_q   <= pick_slot_i;
    pick_offset_q <= WIDE_W'(pick_offset_i);
  end

  assign pick = base[pick_slot_i] + WIDE_W'(pick_offset_i);
  assign pick_read = rd_fire && rd_addr <= pick && pick < rd_addr + WIDE_W'(BURST_BYTES);
  assign pick_write = wb_fire && wb_addr <= pick && pick < wb_addr + plane_bytes[wb_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_reads_q  <= '0;
      pick_writes_q <= '0;
    end else if (frame_fire && frame_slot_i == pick_slot_i) begin
      pick_reads_q  <= '0;
      pick_writes_q <= '0;
    end else begin
      if (pick_read && pick_reads_q != 2'd3) begin
        pick_reads_q <= pick_reads_q + 1'b1;
      end
      if (pick_write && pick_writes_q != 2'd3) begin
        pick_writes_q <= pick_writes_q + 1'b1;
      end
    end
  end

  // READ BEATS OUT PER BUFFER
  logic [2:0][8:0] beats_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_out_q <= '0;
    end else begin
      for (int b = 0; b < 3; b++) begin
        beats_out_q[b] <= beats_out_q[b]
            + ((rd_fire && rd_req.dest[BEAT_W+:BUF_W] == BUF_W'(b)) ? 9'(MAX_BURST) : 9'd0)
            - 9'(rd_resp_valid_i && rd_resp_buf_i == BUF_W'(b));
      end
    end
  end

  // ENVIRONMENT
  // The sequencer offers a slot only while the engine does not hold it, and
  // the control keeps a held slot's context and the two cubes apart.
  always_comb begin
    assume (rst_ni == past_valid_q);
    if (past_valid_q) begin
      assume (pick_slot_i == pick_slot_q && WIDE_W'(pick_offset_i) == pick_offset_q);
    end
    for (int s = 0; s < 2; s++) begin
      assume (cube_base_i[s][$clog2(BURST_BYTES)-1:0] == '0);
      assume (!limit[s][AXI_ADDR_W]);
    end
    assume (limit[0] <= base[1] || limit[1] <= base[0]);
    assume (WIDE_W'(pick_offset_i) < limit[pick_slot_i] - base[pick_slot_i]);
    if (rst_ni) begin
      if (frame_valid_i) begin
        assume (!held_q[frame_slot_i]);
      end
      if (rd_resp_valid_i) begin
        assume (rd_resp_buf_i < 2'd3 && beats_out_q[rd_resp_buf_i] != '0);
      end
      if (row_done_i) begin
        assume (held_q[row_slot_i]);
        assume (32'(u_dut.u_watermark.rows_done_q[row_slot_i])
                + 32'(u_dut.done_row && u_dut.done_slot == row_slot_i) < 32'(planes[row_slot_i]));
      end
    end
  end

  addr_t [1:0] cube_base_q;
  logic  [1:0] n_large_q;
  logic  [1:0] compress_q;
  logic  [1:0] ddm_q;

  always_ff @(posedge clk_i) begin
    cube_base_q <= cube_base_i;
    n_large_q   <= n_large_i;
    compress_q  <= compress_i;
    ddm_q       <= ddm_i;
  end

  always_comb begin
    if (rst_ni && past_valid_q) begin
      for (int s = 0; s < 2; s++) begin
        if (held_q[s]) begin
          assume (cube_base_i[s] == cube_base_q[s] && n_large_i[s] == n_large_q[s] &&
                  compress_i[s] == compress_q[s] && ddm_i[s] == ddm_q[s]);
        end
      end
    end
  end


  // HELPER INVARIANTS
  // What the induction needs: the engine's frame and fill position against
  // the harness counts, the buffers in rotation from the write-back pointer,
  // and the beat and plane accounts of the cut units.
  localparam logic [2:0] FREE = 3'd0, FILL = 3'd1, READY = 3'd2, COMPUTE = 3'd3, OUT = 3'd4,
      WB = 3'd5;

  function automatic logic [1:0] rotate(logic [1:0] index, int unsigned step);
    return 2'((32'(index) + step) % 3);
  endfunction

  logic [2:0][2:0] state;
  logic [2:0] pending;  // filled or in flight, not yet handed to the writer
  logic [2:0] at;  // buffer k places after the write-back pointer
  logic [1:0] wb_ptr;
  logic [1:0] pending_count;
  logic [1:0] out_count;
  logic [1:0][1:0] slot_pending;
  logic [1:0][RANGE_W:0] allocated;
  logic [1:0][K_W-1:0] fill_left;
  logic [1:0][RANGE_W:0] in_writer;
  logic fill_slot;

  always_comb begin
    wb_ptr = u_dut.wb_ptr_q;
    pending_count = '0;
    out_count = '0;
    slot_pending = '0;
    for (int b = 0; b < 3; b++) begin
      state[b] = 3'(u_dut.buf_state_q[b]);
      pending[b] = state[b] inside {FILL, READY, COMPUTE, OUT};
      pending_count = pending_count + 2'(pending[b]);
      out_count = out_count + 2'(state[b] == OUT);
      if (pending[b]) begin
        slot_pending[u_dut.desc_q[b].slot] = slot_pending[u_dut.desc_q[b].slot] + 1'b1;
      end
    end
    fill_slot = u_dut.desc_q[u_dut.u_fill.buf_q].slot;
    for (int s = 0; s < 2; s++) begin
      allocated[s] = (u_dut.frame_active_q && u_dut.frame_slot_q == 1'(s)) ?
          (ddm_i[s] ? u_dut.next_range_q >> $clog2(DDM_RUN_PLANES) : u_dut.next_range_q) :
          jobs[s];
      fill_left[s] = (u_dut.u_fill.active_q && fill_slot == 1'(s)) ?
          K_W'(u_dut.u_fill.bursts_left_q) : '0;
      in_writer[s] = (RANGE_W + 1)'(u_dut.done_plane && u_dut.done_slot == 1'(s))
          + (RANGE_W + 1)'(u_dut.u_writer.active_q && u_dut.u_writer.slot_q == 1'(s));
      for (int k = 0; k < 8; k++) begin
        if (4'(k) < u_dut.u_writer.planes_q && u_dut.u_writer.plane_slot_q[k] == 1'(s)) begin
          in_writer[s] = in_writer[s] + 1'b1;
        end
      end
    end
  end


  always_comb begin
    if (rst_ni && past_valid_q) begin
      // frame intake
      if (u_dut.frame_active_q) begin
        assert (held_q[u_dut.frame_slot_q]);
        assert (u_dut.next_range_q < planes[u_dut.frame_slot_q]);
        assert (!ddm_i[u_dut.frame_slot_q]
                || u_dut.next_range_q[$clog2(DDM_RUN_PLANES)-1:0] == '0);
        assert (WIDE_W'(u_dut.plane_addr_q) == base[u_dut.frame_slot_q]
                + WIDE_W'(u_dut.next_range_q) * unit_bytes[u_dut.frame_slot_q]);
      end

      // fill position
      if (u_dut.u_fill.active_q) begin
        assert (state[u_dut.u_fill.buf_q] == FILL);
        assert (held_q[fill_slot]);
        assert (u_dut.u_fill.bursts_left_q != '0);
        assert (32'(u_dut.u_fill.bursts_left_q) <= 32'(plane_bursts[fill_slot]));
        assert (WIDE_W'(u_dut.u_fill.addr_q) == base[fill_slot]
                + WIDE_W'(read_q[fill_slot]) * WIDE_W'(BURST_BYTES));
        assert (WIDE_W'(u_dut.u_fill.addr_q)
                + WIDE_W'(u_dut.u_fill.bursts_left_q) * WIDE_W'(BURST_BYTES)
                == WIDE_W'(u_dut.desc_q[u_dut.u_fill.buf_q].plane_addr) + plane_bytes[fill_slot]);
      end
      for (int s = 0; s < 2; s++) begin
        if (held_q[s]) begin
          assert (read_q[s] <= total[s]);
          assert (handed_q[s] <= jobs[s]);
          assert (32'(read_q[s]) + 32'(fill_left[s]) == 32'(allocated[s]) * 32'(plane_bursts[s]));
          assert (32'(handed_q[s]) + 32'(slot_pending[s]) == 32'(allocated[s]));
          assert (!ddm_i[s]
                  || u_dut.u_watermark.planes_done_q[s][$clog2(DDM_RUN_PLANES)-1:0] == '0);
          assert (32'(u_dut.u_watermark.rows_done_q[s])
                  + 32'(u_dut.done_row && u_dut.done_slot == 1'(s)) <= 32'(planes[s]));
          assert (32'(u_dut.u_watermark.planes_done_q[s]) + 32'(in_writer[s]) * 32'(step[s])
                  == 32'(handed_q[s]) * 32'(step[s]));
          assert (u_dut.u_watermark.published_q[s] <= u_dut.u_watermark.level[s]);
        end else begin
          assert (slot_pending[s] == '0);
          assert (in_writer[s] == '0);
          assert (u_dut.u_watermark.level[s] == u_dut.u_watermark.published_q[s]);
          assert (u_dut.u_watermark.planes_done_q[s] == u_dut.u_watermark.published_q[s]);
          assert (u_dut.u_watermark.rows_done_q[s] == u_dut.u_watermark.published_q[s]);
          assert (u_dut.u_watermark.published_q[s][$clog2(DDM_RUN_PLANES)-1:0] == '0);
          assert (!(u_dut.done_row && u_dut.done_slot == 1'(s)));
          assert (!(u_dut.frame_active_q && u_dut.frame_slot_q == 1'(s)));
        end
      end
      if (held_q[pick_slot_i]) begin
        assert (pick_reads_q == 2'(WIDE_W'(pick_offset_i)
                                   < WIDE_W'(read_q[pick_slot_i]) * WIDE_W'(BURST_BYTES)));
        assert (pick_writes_q == 2'(WIDE_W'(pick_offset_i)
                                    < WIDE_W'(handed_q[pick_slot_i]) * plane_bytes[pick_slot_i]));
      end
      if (wm_valid && held_q[wm_slot]) begin
        assert (wm_count == u_dut.u_watermark.published_q[wm_slot]);
      end
      assert (u_dut.u_watermark.behind != 2'b11);

      // buffers in rotation
      assert (u_dut.wb_ptr_q < 2'd3 && u_dut.fill_ptr_q < 2'd3 && u_dut.cmp_ptr_q < 2'd3);
      assert (!u_dut.u_fill.active_q || u_dut.u_fill.buf_q < 2'd3);
      assert (!u_dut.u_writer.active_q || u_dut.u_writer.buf_q < 2'd3);
      for (int k = 0; k < 3; k++) begin
        at[k] = pending[rotate(wb_ptr, k)];
      end
      assert (at[2] -> at[1]);
      assert (at[1] -> at[0]);
      assert (u_dut.fill_ptr_q == rotate(wb_ptr, 32'(pending_count)));
      // A DDM buffer stays at the compute pointer until its last plane job
      assert (u_dut.cmp_ptr_q == rotate(wb_ptr, 32'(out_count) + 32'(u_dut.u_compute.count_q)
                                        - 32'(u_dut.cmp_plane_q != '0)));
      if (u_dut.cmp_plane_q != '0) begin
        assert (u_dut.u_compute.count_q != '0);
        assert (u_dut.u_compute.queue_q[u_dut.u_compute.count_q-1'b1] == u_dut.cmp_ptr_q);
        assert (u_dut.desc_q[u_dut.cmp_ptr_q].ddm);
        assert (state[u_dut.cmp_ptr_q] == COMPUTE);
      end
      for (int k = 0; k < 3; k++) begin
        if (32'(k) < 32'(u_dut.u_compute.count_q)) begin
          assert (u_dut.u_compute.complete_q[k] == !(32'(k) + 1 == 32'(u_dut.u_compute.count_q)
                                                     && u_dut.cmp_plane_q != '0));
        end
      end
      assert (u_dut.u_compute.count_q <= pending_count - out_count);
      for (int k = 0; k < 3; k++) begin
        logic [1:0] b;
        logic [1:0] earlier;
        b = rotate(wb_ptr, k);
        earlier = '0;
        for (int j = 0; j < k; j++) begin
          earlier = earlier + 2'(u_dut.desc_q[rotate(wb_ptr, j)].slot == u_dut.desc_q[b].slot);
        end
        if (at[k]) begin
          assert (held_q[u_dut.desc_q[b].slot]);
          assert (u_dut.desc_q[b].compress == compress_i[u_dut.desc_q[b].slot]);
          assert (u_dut.desc_q[b].ddm == ddm_i[u_dut.desc_q[b].slot]);
          assert (32'(u_dut.desc_q[b].range) == (32'(handed_q[u_dut.desc_q[b].slot]) + 32'(earlier))
                  * 32'(step[u_dut.desc_q[b].slot]));
          assert (u_dut.desc_q[b].first == (u_dut.desc_q[b].range == '0));
          assert (WIDE_W'(u_dut.desc_q[b].plane_addr) == base[u_dut.desc_q[b].slot]
                  + WIDE_W'(u_dut.desc_q[b].range) * unit_bytes[u_dut.desc_q[b].slot]);
          if (32'(k) < 32'(out_count)) begin
            assert (state[b] == OUT);
          end else if (32'(k) < 32'(out_count) + 32'(u_dut.u_compute.count_q)) begin
            assert (state[b] == COMPUTE);
            assert (u_dut.u_compute.queue_q[k-out_count] == b);
          end else begin
            assert (state[b] inside {FILL, READY});
          end
        end else begin
          assert (state[b] inside {FREE, WB});
        end
      end

      // cut writer
      for (int b = 0; b < 3; b++) begin
        assert ((state[b] == WB) == (u_dut.u_writer.active_q && u_dut.u_writer.buf_q == 2'(b)));
      end
      if (u_dut.u_writer.active_q) begin
        assert (u_dut.u_writer.slot_q == u_dut.desc_q[u_dut.u_writer.buf_q].slot);
        assert (held_q[u_dut.u_writer.slot_q]);
      end
      assert (u_dut.u_writer.planes_q <= 4'd8);

      // fill beats per buffer
      for (int b = 0; b < 3; b++) begin
        logic [K_W-1:0] beats;
        beats = K_W'(u_dut.u_fill.received_q[b]) + K_W'(beats_out_q[b])
            + K_W'(u_dut.u_fill.resp_valid_q && u_dut.u_fill.resp_buf_q == 2'(b))
            + ((u_dut.u_fill.active_q && u_dut.u_fill.buf_q == 2'(b)) ?
               K_W'(u_dut.u_fill.bursts_left_q) * K_W'(MAX_BURST) : '0);
        if (state[b] == FILL) begin
          logic [K_W-1:0] plane_beats;
          plane_beats = plane_bursts[u_dut.desc_q[b].slot] * K_W'(MAX_BURST);
          assert (K_W'(u_dut.u_fill.target_q[b]) == plane_beats);
          if (u_dut.u_fill.done_o[b]) begin
            assert (beats == '0);
          end else begin
            assert (beats == plane_beats);
            assert (K_W'(u_dut.u_fill.received_q[b]) < plane_beats);
          end
        end else begin
          assert (!u_dut.u_fill.done_o[b]);
          assert (beats == '0);
        end
      end
      assert (!(u_dut.u_fill.resp_valid_q && u_dut.u_fill.resp_buf_q == 2'd3));
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni && past_valid_q) begin
      if (rd_fire) begin
        assert (rd_in != '0);
      end
      if (wb_fire) begin
        assert (wb_in != '0);
      end
      for (int s = 0; s < 2; s++) begin
        if (rd_fire && rd_in[s]) begin
          assert (held_q[s]);
          assert (read_q[s] < total[s]);
          assert (rd_addr == base[s] + WIDE_W'(read_q[s]) * WIDE_W'(BURST_BYTES));
        end
        if (wb_fire && wb_in[s]) begin
          assert (held_q[s]);
          assert (handed_q[s] < jobs[s]);
          assert (wb_addr == base[s] + WIDE_W'(handed_q[s]) * plane_bytes[s]);
          assert (read_q[s] >= (K_W'(handed_q[s]) + 1'b1) * plane_bursts[s]);
        end
        if (held_q[s] && finish[s]) begin
          assert (read_q[s] == total[s]);
          assert (handed_q[s] == jobs[s]);
        end
      end
      assert (pick_reads_q <= 2'd1);
      assert (pick_writes_q <= pick_reads_q);
      if (held_q[pick_slot_i] && finish[pick_slot_i]) begin
        assert (pick_reads_q == 2'd1 && pick_writes_q == 2'd1);
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_ni && past_valid_q) begin
      cover (pick_read);
      cover (rd_fire && compress_i[pick_slot_i] && read_q[pick_slot_i] == plane_bursts[pick_slot_i]);
      cover (rd_fire && !compress_i[pick_slot_i] && read_q[pick_slot_i] == plane_bursts[pick_slot_i]);
      cover (rd_fire && ddm_i[pick_slot_i] && compress_i[pick_slot_i]
             && read_q[pick_slot_i] == plane_bursts[pick_slot_i]);
    end
  end

endmodule
