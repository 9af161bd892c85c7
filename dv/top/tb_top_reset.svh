  // PORTS IN RESET
  // No port may accept a transfer until the block leaves reset on the second rising edge after
  // rst_ni rises, so every ready and valid output of the block is checked on each edge before that.
  int unsigned reset_edges = 0;  // rising edges since rst_ni rose
  always @(posedge clk) begin
    reset_edges = rst_n ? reset_edges + 1 : 0;
    if (reset_edges <= 2 && (tready !== '0 || pready !== 1'b0 || awvalid !== 1'b0 ||
                             wvalid !== 1'b0 || arvalid !== 1'b0 || bready !== 1'b0 ||
                             rready !== 1'b0)) begin
      fail($sformatf("in reset: TREADY %b PREADY %b AWVALID %b WVALID %b ARVALID %b %s", tready,
                     pready, awvalid, wvalid, arvalid, $sformatf("BREADY %b RREADY %b", bready,
                                                                 rready)));
    end
  end

  // SNAPSHOT READS
  // Doppler plane fills are 16-beat bursts on 512-byte steps, so any other cube read is a snapshot
  // of the angle engine. A snapshot of 768 bytes always has one such burst. The reset waits for
  // three snapshot beats in a row, so that the engine is still taking snapshot data when it falls,
  // whatever the delay through the memory port.
  bit          snapshot_tag      [NUM_AXI_IDS];
  addr_t       snapshot_addr     [NUM_AXI_IDS];
  int unsigned snapshot_left     [NUM_AXI_IDS];
  int unsigned snapshot_length   [NUM_AXI_IDS];
  int unsigned reads_open = 0;  // read bursts whose last beat has not returned
  int unsigned snapshot_order    [int];  // detections in the order of their first snapshot beat
  int          snapshot_cell = -1;  // range * 256 + Doppler bin of the detection at the reset
  int unsigned snapshot_target = 2;  // first detection in that order that the reset may meet
  int unsigned snapshot_run = 0;  // rising edges in a row with a snapshot beat
  bit          snapshot_armed = 1'b0;
  bit          snapshot_hit = 1'b0;
  int unsigned snapshot_hit_tag = 0;

  function automatic int snapshot_cell_of(addr_t addr);
    int unsigned slot = (addr >= CUBE_BASE[1]) ? 1 : 0;
    longint unsigned offset = longint'(addr) - longint'(CUBE_BASE[slot]);
    longint unsigned plane = longint'(NUM_VCH * 4) << committed[0][7:4];
    return int'(offset / plane) * 256 + int'((offset % plane) / (NUM_VCH * 4));
  endfunction

  function automatic int unsigned snapshot_beats_open();
    int unsigned count = 0;
    for (int t = 0; t < NUM_AXI_IDS; t++) if (snapshot_tag[t]) count += snapshot_left[t];
    return count;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_AXI_IDS; t++) snapshot_tag[t] = 1'b0;
      reads_open = 0;
    end else begin
      if (arvalid && arready) begin
        snapshot_tag[arid] = araddr >= CUBE_BASE[0] && araddr < CUBE_BASE[1] + addr_t'(CUBE_SIZE) &&
            (arlen != AXI_LEN_W'(15) || araddr[8:0] != '0);
        snapshot_addr[arid] = araddr;
        snapshot_left[arid] = int'(arlen) + 1;
        snapshot_length[arid] = int'(arlen) + 1;
        reads_open++;
      end
      snapshot_run = (rvalid && rready && snapshot_tag[rid]) ? snapshot_run + 1 : 0;
      if (rvalid && rready) begin
        if (snapshot_tag[rid]) begin
          automatic int detection = snapshot_cell_of(snapshot_addr[rid]);
          if (!snapshot_order.exists(detection)) begin
            snapshot_order[detection] = snapshot_order.num() + 1;
          end
          if (snapshot_armed && !snapshot_hit && snapshot_order[detection] >= snapshot_target &&
              snapshot_run >= 3) begin
            snapshot_hit = 1'b1;
            snapshot_hit_tag = int'(rid);
            snapshot_cell = detection;
          end
          snapshot_left[rid]--;
        end
        if (rlast) begin
          snapshot_tag[rid] = 1'b0;
          reads_open--;
        end
      end
    end
  end

  // RING WRITES
  // W beats follow AWVALID in order across all IDs, and B responses on one ID return in AW order,
  // so each ring burst is followed from the cycle its AWVALID rises to its B response.
  typedef struct {
    addr_t       addr;
    int unsigned beats;
    int unsigned sent;
    bit          accepted;
  } ring_burst_t;

  ring_burst_t         ring_bursts[$];
  logic [AXI_ID_W-1:0] write_order[$];  // AWIDs from AWVALID to WLAST
  bit                  write_presented = 1'b0;
  bit                  ring_armed = 1'b0;
  bit                  ring_hit = 1'b0;
  localparam int unsigned RING_B_HOLD = 24_000;  // ring B delay, long enough for the next burst

  // Ring bursts with their AW accepted and no B yet, of those with every W beat sent, and bursts
  // with W beats still to send
  function automatic int unsigned ring_count(bit accepted, bit data_done);
    int unsigned count = 0;
    foreach (ring_bursts[k]) begin
      if (accepted && !ring_bursts[k].accepted) continue;
      if (data_done && ring_bursts[k].sent < ring_bursts[k].beats) continue;
      if (!accepted && !data_done && ring_bursts[k].sent == ring_bursts[k].beats) continue;
      count++;
    end
    return count;
  endfunction

  function automatic string ring_state();
    string text = "";
    foreach (ring_bursts[k]) begin
      text = {text, $sformatf(" %h (%0d of %0d W beats sent, AW %s)", ring_bursts[k].addr,
                              ring_bursts[k].sent, ring_bursts[k].beats,
                              ring_bursts[k].accepted ? "accepted" : "waiting")};
    end
    return text;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_bursts.delete();
      write_order.delete();
      write_presented = 1'b0;
    end else begin
      if (awvalid && !write_presented) begin
        write_order.push_back(awid);
        if (awid == AXI_ID_W'(WR_PCLOUD)) begin
          ring_bursts.push_back('{addr: awaddr, beats: int'(awlen) + 1, sent: 0, accepted: 1'b0});
        end
      end
      write_presented = awvalid && !awready;
      if (awvalid && awready && awid == AXI_ID_W'(WR_PCLOUD)) begin
        foreach (ring_bursts[k]) begin
          if (!ring_bursts[k].accepted) begin
            ring_bursts[k].accepted = 1'b1;
            break;
          end
        end
      end
      if (bvalid && bready && bid == AXI_ID_W'(WR_PCLOUD) && ring_bursts.size() > 0) begin
        void'(ring_bursts.pop_front());
      end
      if (wvalid && wready && write_order.size() > 0) begin
        if (write_order[0] == AXI_ID_W'(WR_PCLOUD)) begin
          foreach (ring_bursts[k]) begin
            if (ring_bursts[k].sent < ring_bursts[k].beats) begin
              ring_bursts[k].sent++;
              if (ring_armed && ring_bursts[k].sent >= 2 && ring_bursts[k].sent < ring_bursts[k].beats &&
                  ring_count(1'b1, 1'b1) > 0) begin
                ring_hit = 1'b1;
              end
              break;
            end
          end
        end
        if (wlast) void'(write_order.pop_front());
      end
    end
  end

  // STATE AT THE RESET EDGE
  // AXI state is taken as the last rising edge left it, and the APB phase on the first rising edge
  // in reset, because the host may raise PSEL at the same falling edge as the reset.
  longint unsigned reset_cycle = 0;
  int unsigned     reset_snapshot_beats = 0;
  int unsigned     reset_reads_open = 0;
  int unsigned     reset_ring_waiting_b = 0;
  int unsigned     reset_ring_data_done = 0;
  int unsigned     reset_ring_sending = 0;
  string           reset_ring_bursts = "";
  bit              reset_psel = 1'b0;
  bit              reset_penable = 1'b0;
  bit              reset_apb_taken = 1'b0;

  always @(negedge rst_n) begin
    reset_cycle = cycle;
    reset_snapshot_beats = snapshot_beats_open();
    reset_reads_open = reads_open;
    reset_ring_waiting_b = ring_count(1'b1, 1'b0);
    reset_ring_data_done = ring_count(1'b1, 1'b1);
    reset_ring_sending = ring_count(1'b0, 1'b0);
    reset_ring_bursts = ring_state();
    reset_apb_taken = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n && !reset_apb_taken) begin
      reset_psel = psel;
      reset_penable = penable;
      reset_apb_taken = 1'b1;
    end
  end

  function automatic void note_reset_point(string kind, string detail);
    $fwrite(events_fd, "reset_point %0d %0d %s %s\n", segment, reset_cycle, kind, detail);
    $display("tb_top: reset %0d at cycle %0d, %s: %s", segment, reset_cycle, kind, detail);
    $fflush();
  endfunction

  task automatic reset_point_missed(string what);
    $fwrite(events_fd, "reset_point_missed %0d %0d %s\n", segment, cycle, what);
    $fflush();
    $fatal(1, "TEST FAILED reset point not reached: %s", what);
  endtask

  // APB TRANSFER ACROSS RESET
  // The transfer is made on the host directly, because the register process would take it as the
  // next posted access. Every caller holds off the handler and all other register accesses.
  logic [31:0] pending_data;
  bit          pending_done = 1'b0;

  task automatic pending_read(logic [15:0] addr);
    pending_done = 1'b0;
    u_apb.read(addr, pending_data);
    pending_done = 1'b1;
  endtask

  // As leave_reset, with the transfer that the reset met as the APB access of the first cycle.
  // With wait_states at -1 the count is only bounded, by one wait state for the reset and one for
  // a table read.
  task automatic leave_reset_pending(string name, logic [31:0] expected, int wait_states);
    int unsigned waited = 0;
    @(negedge clk);
    rst_n = 1'b1;
    mem_rst_n = 1'b1;
    for (int edge_count = 1; edge_count <= 2; edge_count++) begin
      @(posedge clk);
      if (tready !== '0)
        fail($sformatf("TREADY %b on rising edge %0d of the synchronizer", tready, edge_count));
    end
    u_mem.set_master_reset(1'b0);
    @(negedge clk);
    beat_command++;

    @(posedge clk);
    if (tready !== '1) fail($sformatf("TREADY %b in the first cycle after reset", tready));
    if (!(psel && penable)) fail($sformatf("%s not in its access phase after reset", name));
    while (pready !== 1'b1 && waited < 8) begin
      waited++;
      @(posedge clk);
    end
    wait (pending_done);
    $fwrite(events_fd, "reset_apb %0d %0d %08h %s\n", segment, waited, pending_data, name);
    $display("tb_top: %s completed after reset with %0d wait states, data %08h", name, waited,
             pending_data);
    if (pending_data !== expected) begin
      fail($sformatf("%s reads %h after reset, expected %h", name, pending_data, expected));
    end
    if (wait_states >= 0 && waited != wait_states) begin
      fail($sformatf("%s took %0d wait states after reset, expected %0d", name, waited,
                     wait_states));
    end
    if (wait_states < 0 && waited > 2) begin
      fail($sformatf("%s took %0d wait states after reset", name, waited));
    end
    note_request();
    handler_enable = 1'b1;
  endtask

  task automatic hold_handler();
    handler_enable = 1'b0;
    wait (!handler_busy);
  endtask

  task automatic restart_block();
    program_regions();
    program_profile();
    enable();
  endtask

  // RESET UNDER TRAFFIC
  // Three resets, each followed by a good frame. The first meets a table read in its access phase
  // after the read's wait state, with no frame in flight. The second comes while snapshot data of
  // the second or a later detection of a frame stream in, and meets a read of ID in its setup
  // cycle. The third comes while the point-cloud writer has a ring burst waiting for its B response
  // and is sending the W beats of the next. The AXI slave path is reset with
  // the block each time, because the block may only be reset under AXI traffic together with it,
  // and the memory keeps its contents.
  task automatic run_reset_traffic();
    localparam int unsigned TABLE_ENTRY = 5;
    longint unsigned limit;

    // Table read in its access phase
    hold_handler();
    fork
      pending_read(TABLE_RANGE_WINDOW + 16'(4 * TABLE_ENTRY));
    join_none
    do @(posedge clk); while (!(psel && penable));
    if (pready !== 1'b0) reset_point_missed("table read completed before the reset");
    reset_block(1'b1, 5);
    if (!(reset_psel && reset_penable)) reset_point_missed("table read not in its access phase");
    note_reset_point("apb_access", $sformatf(
                     "table read at %h in its access phase after one wait state, PREADY not seen",
                     TABLE_RANGE_WINDOW + 16'(4 * TABLE_ENTRY)));
    leave_reset_pending("table read", hann(TABLE_ENTRY, 1 << staged[0][3:0]), -1);
    restart_block();

    // Angle engine in mid-detection
    send_frame(0);
    send_frame(1);
    wait_frames(1, 1_500_000);
    hold_handler();
    snapshot_order.delete();
    snapshot_armed = 1'b1;
    limit = cycle + 1_000_000;
    wait (snapshot_hit || cycle >= limit);
    if (!snapshot_hit) reset_point_missed("no three snapshot beats in a row from the second detection on");
    fork
      pending_read(REG_ID);
    join_none
    reset_block(1'b1, 5);
    snapshot_armed = 1'b0;
    if (reset_snapshot_beats == 0) reset_point_missed("snapshot data all returned at the reset");
    if (!(reset_psel && !reset_penable)) reset_point_missed("ID read not in its setup cycle");
    note_reset_point("angle", $sformatf(
                     "detection %0d at range %0d Doppler %0d, beat %0d of %0d of ARID %0d at %h, %s",
                     snapshot_order[snapshot_cell], snapshot_cell / 256, snapshot_cell % 256,
                     snapshot_length[snapshot_hit_tag] - snapshot_left[snapshot_hit_tag],
                     snapshot_length[snapshot_hit_tag], snapshot_hit_tag,
                     snapshot_addr[snapshot_hit_tag], $sformatf(
                     "%0d snapshot beats of %0d detections still to return, %0d read bursts open, %s",
                     reset_snapshot_beats, snapshot_order.num(), reset_reads_open,
                     "ID read in its setup cycle")));
    leave_reset_pending("ID read", ID_VALUE, 1);
    restart_block();

    // Point-cloud writer with ring bursts open
    send_frame(0);
    send_frame(1);
    wait_frames(1, 1_500_000);
    hold_handler();
    u_mem.extra_write_latency[WR_PCLOUD] = RING_B_HOLD;
    ring_armed = 1'b1;
    limit = cycle + 1_000_000;
    wait (ring_hit || cycle >= limit);
    if (!ring_hit) reset_point_missed("no second ring burst while one waited for its B response");
    reset_block(1'b1, 5);
    ring_armed = 1'b0;
    u_mem.extra_write_latency[WR_PCLOUD] = 0;
    if (reset_ring_data_done == 0 || reset_ring_sending == 0) begin
      reset_point_missed("ring bursts not open as armed at the reset");
    end
    note_reset_point("pcloud", $sformatf(
                     "%0d ring bursts accepted without B response, %0d of them with all W beats sent, ring bursts:%s",
                     reset_ring_waiting_b, reset_ring_data_done, reset_ring_bursts));
    leave_reset(1'b1);
    restart_block();

    send_frame(0);
    finish(1, 1);
  endtask
