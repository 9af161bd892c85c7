  // ABORTED FRAMES IN FLIGHT
  // Frame 0 gets the first chirps of a frame and frame 1 a single chirp. Each is aborted by
  // the next frame start a few cycles after its last chirp has closed on every port. Frame 2's
  // frame start also meets the chirp-buffer half of frame 0's last chirp while that chirp is still
  // being read, so frame 2 is aborted by overflow in the cycle of its grant. Frame 0's last chirp
  // is the second chirp of its second tile and reaches the cube writer after all three aborts.
  // Frames 3 and 4 follow once every read has ended and must hold their own samples only. The
  // frames are DDM unless +tdm keeps the TDM profile, and +compress and +l_log2 apply to either.
  localparam int unsigned FLIGHT_DELAY = 10;  // last chirp closed on every port to the frame start
  localparam int unsigned FLIGHT_SETTLE = 40;  // frame 0's abort to the ERR_STATUS read
  localparam int unsigned FLIGHT_PIPELINE = 16;  // close to read and read end to release
  localparam int unsigned FLIGHT_FREE = 5;  // cube write B response to the slot reading FREE
  localparam int unsigned FLIGHT_FRAMES = 5;

  // One process counts the cycles and takes the beats, the interrupts and the cube writes, so
  // every figure comes from one count. Chirps are numbered across frames, as the chirp buffer does.
  bit              flight_monitor = 1'b0;
  bit              flight_irq_level = 1'b0;
  longint unsigned flight_clock = 0;
  int unsigned     flight_chirp    [NUM_PORTS];  // chirp starts on the port since the monitor was armed
  longint unsigned flight_start    [NUM_PORTS] [int];
  longint unsigned flight_close    [NUM_PORTS] [int];  // beat with TLAST
  int unsigned     flight_beats    [NUM_PORTS] [int];
  int unsigned     flight_requests = 0;
  longint unsigned flight_request  [int];  // cycles with a frame-start beat on any port
  longint unsigned flight_irq      [$];  // rises of irq_o
  longint unsigned flight_aw       [$];  // cube write bursts in AW order
  int unsigned     flight_aw_slot  [$];
  longint unsigned flight_b        [$];  // their B responses, in order on the one ID

  always @(posedge clk) begin
    bit frame_start;
    flight_clock++;
    if (flight_monitor && rst_n) begin
      frame_start = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (tvalid[p] && tready[p]) begin
          if (tuser[p][TUSER_FRAME_BIT]) frame_start = 1'b1;
          if (tuser[p][TUSER_CHIRP_BIT]) begin
            flight_start[p][flight_chirp[p]] = flight_clock;
            flight_beats[p][flight_chirp[p]] = 0;
            flight_chirp[p]++;
          end
          if (flight_chirp[p] > 0) begin
            flight_beats[p][flight_chirp[p]-1]++;
            if (tlast[p]) flight_close[p][flight_chirp[p]-1] = flight_clock;
          end
        end
      end
      if (frame_start) begin
        flight_request[flight_requests] = flight_clock;
        flight_requests++;
      end
      if (irq && !flight_irq_level) flight_irq.push_back(flight_clock);
      if (awvalid && awready && awid == AXI_ID_W'(WR_CUBE)) begin
        flight_aw.push_back(flight_clock);
        flight_aw_slot.push_back((awaddr >= CUBE_BASE[1]) ? 1 : 0);
      end
      if (bvalid && bready && bid == AXI_ID_W'(WR_CUBE)) flight_b.push_back(flight_clock);
    end
    flight_irq_level = irq;
  end

  // Earliest start and last close of a chirp over the ports, 0 when a port has not seen it
  function automatic longint unsigned flight_chirp_start(int c);
    longint unsigned first = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!flight_start[p].exists(c)) return 0;
      if (first == 0 || flight_start[p][c] < first) first = flight_start[p][c];
    end
    return first;
  endfunction

  function automatic longint unsigned flight_chirp_close(int c);
    longint unsigned latest = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!flight_close[p].exists(c)) return 0;
      if (flight_close[p][c] > latest) latest = flight_close[p][c];
    end
    return latest;
  endfunction

  // The next frame's frame-start beats come delay cycles after the last chirp sent has closed on
  // every port. A beat driven after s more falling edges is taken at count flight_clock + s + 1.
  task automatic flight_start_after(int unsigned delay);
    longint target;
    @(negedge clk);
    target = longint'(flight_chirp_close(int'(flight_chirp[0]) - 1)) + longint'(delay);
    if (target - longint'(flight_clock) - 1 < 0) begin
      fail($sformatf("frame start set up %0d cycles too late for a delay of %0d",
                     longint'(flight_clock) + 1 - target, delay));
      target = longint'(flight_clock) + 1;
    end
    for (int p = 0; p < NUM_PORTS; p++) port_skew[p] = int'(target - longint'(flight_clock) - 1);
  endtask

  task automatic run_abort_inflight();
    int unsigned bands[NUM_TX];
    int unsigned range_log2;
    int unsigned read_time;
    bit tdm = $test$plusargs("tdm");
    bit compress = committed[0][PROFILE_COMPRESS_BIT];
    int unsigned loops_log2 = committed[0][7:4];
    int unsigned tile_chirps = (compress ? 128 : 64) / NUM_RX;
    int unsigned frame_chirps = (tdm ? NUM_TX : 1) << loops_log2;
    int unsigned first_chirps = tile_chirps + 2;
    int unsigned delay[2] = '{FLIGHT_DELAY, FLIGHT_DELAY};
    logic [31:0] reasons = '0;
    longint unsigned reasons_read = 0;
    // +first_chirps, +delay_frame1 and +delay_frame2 move the stimulus for probes
    void'($value$plusargs("first_chirps=%d", first_chirps));
    void'($value$plusargs("delay_frame1=%d", delay[0]));
    void'($value$plusargs("delay_frame2=%d", delay[1]));

    // N = 128, M = 4, transmitters 0 to 2 on bands 0 to 2, unless +tdm keeps the TDM profile
    if (!tdm) begin
      foreach (bands[k]) bands[k] = (k < 3) ? k : 0;
      stage_ddm(7, loops_log2, 2, NUM_TX'(3'b111), band_list(bands));
      staged[0][PROFILE_COMPRESS_BIT] = compress;
      program_profile();
    end
    range_log2 = committed[0][3:0];
    read_time = (NUM_RX << range_log2) / 2;
    if (first_chirps < 2 || first_chirps >= frame_chirps) begin
      $fatal(1, "TEST FAILED frame 0 needs 2 to %0d chirps, not %0d", frame_chirps - 1, first_chirps);
    end
    set_timing(beat_interval, read_time + 64);

    for (int f = 0; f < 3; f++) expect_abort(f);
    wait (!handler_busy && !irq);
    foreach (flight_chirp[p]) flight_chirp[p] = 0;
    flight_monitor = 1'b1;
    gap_tail_idle = 1'b0;
    fork
      begin
        send_frame(0, first_chirps);
        flight_start_after(delay[0]);
        send_frame(1, 1);
        flight_start_after(delay[1]);
        send_frame(2, 1);
      end
      begin
        // Frame 0's reason alone, before frame 2's request
        wait (flight_requests >= 2);
        repeat (FLIGHT_SETTLE) @(posedge clk);
        reg_read(REG_ERR_STATUS, reasons);
        reasons_read = flight_clock;
      end
    join
    for (int p = 0; p < NUM_PORTS; p++) port_skew[p] = 0;
    gap_tail_idle = 1'b1;

    // Frame 3 starts the idle gap after frame 2's last beat, so both halves are released and the
    // lanes are empty.
    @(negedge clk);
    while (flight_clock < flight_chirp_close(int'(flight_chirp[0]) - 1) + gap_after_frame(range_log2))
      @(negedge clk);
    send_frame(3);
    send_frame(4);
    finish(2, 1, 3);
    flight_monitor = 1'b0;
    check_abort_bits(32'h1 << ERR_ABORT_EARLY_START | 32'h1 << ERR_ABORT_OVERFLOW);
    check_inflight(first_chirps, tile_chirps, read_time, delay, reasons, reasons_read);
  endtask

  // Stimulus, slots and abort interrupts as the ports show them
  task automatic check_inflight(int unsigned first_chirps, int unsigned tile_chirps,
                                int unsigned read_time,
                                int unsigned delay[2], logic [31:0] reasons,
                                longint unsigned reasons_read);
    int last = int'(first_chirps) - 1;  // frame 0's last chirp
    int unsigned n = 1 << committed[0][3:0];
    longint unsigned read_end[int];
    longint unsigned frame_start[FLIGHT_FRAMES];
    longint unsigned gap[2];
    int first_write = -1;
    int dropped_irq[2] = '{-1, -1};

    if (flight_requests != FLIGHT_FRAMES) begin
      fail($sformatf("%0d frame requests seen, expected %0d", flight_requests, FLIGHT_FRAMES));
      return;
    end
    foreach (frame_start[f]) frame_start[f] = flight_request[f];

    // chirps of frames 0 to 2, together on every port and whole
    for (int c = 0; c <= last + 2; c++) begin
      if (flight_chirp_start(c) == 0 || flight_chirp_close(c) == 0) begin
        fail($sformatf("chirp %0d not seen on every port", c));
        return;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (flight_start[p][c] != flight_chirp_start(c) || flight_beats[p][c] != n) begin
          fail($sformatf("chirp %0d on port %0d: start %0d against %0d, %0d beats", c, p,
                         flight_start[p][c], flight_chirp_start(c), flight_beats[p][c]));
        end
      end
    end
    if (flight_chirp_start(last + 1) != frame_start[1] || flight_chirp_start(last + 2) != frame_start[2]
        || flight_chirp_start(last + 3) != frame_start[3]) begin
      fail("frames 1 to 3 do not start on the chirps after frame 0's last one");
    end

    // E(c) = max(C(c), E(c-1)) + F over the chirps read, frame 0's and frame 1's
    for (int c = 0; c <= last + 1; c++) begin
      longint unsigned close = flight_chirp_close(c);
      longint unsigned previous = (c > 0) ? read_end[c-1] : 0;
      read_end[c] = ((close > previous) ? close : previous) + longint'(read_time);
      if (c >= 2 && flight_chirp_start(c) < read_end[c-2] + FLIGHT_PIPELINE) begin
        fail($sformatf("chirp %0d starts %0d cycles after the read of chirp %0d ended, %s", c,
                       longint'(flight_chirp_start(c)) - longint'(read_end[c-2]), c - 2,
                       "so it may overflow"));
      end
    end
    gap[0] = frame_start[1] - flight_chirp_close(last);
    gap[1] = frame_start[2] - flight_chirp_close(last + 1);
    $display("figure chirp period %0d, beat interval %0d, F %0d, frame 0 has %0d chirps, %s",
             flight_chirp_start(1) - flight_chirp_start(0), beat_interval, read_time, first_chirps,
             $sformatf("its last chirp %0d in tile %0d of %0d chirps", last, last / tile_chirps,
                       tile_chirps));
    $display("figure frame 0 last chirp closed in cycle %0d and read out by %0d, %s",
             flight_chirp_close(last), read_end[last],
             $sformatf("frame 1 requested in cycle %0d (%0d after the close)", frame_start[1], gap[0]));
    $display("figure frame 1 chirp closed in cycle %0d, frame 2 requested in cycle %0d (%0d after), %s",
             flight_chirp_close(last + 1), frame_start[2], gap[1],
             $sformatf("%0d cycles before frame 0's last chirp is read out",
                       longint'(read_end[last]) - longint'(frame_start[2])));
    $display("figure frame 1 chirp read out by %0d, frame 3 requested in cycle %0d (%0d after)",
             read_end[last+1], frame_start[3], longint'(frame_start[3]) - longint'(read_end[last+1]));
    if (gap[0] != delay[0] || gap[1] != delay[1]) begin
      fail($sformatf("frame starts %0d and %0d cycles after the close, intended %0d and %0d", gap[0],
                     gap[1], delay[0], delay[1]));
    end
    if (frame_start[2] >= read_end[last]) begin
      fail("frame 2 starts after frame 0's last chirp is read out, so it need not overflow");
    end
    if (frame_start[3] < read_end[last+1] + FLIGHT_PIPELINE) begin
      fail("frame 3 starts before every read has ended");
    end

    // Slot 0 is FREE for frame 2, no cube write goes out while every frame is aborted, and frame 3
    // takes slot 0 from two FREE slots.
    foreach (flight_aw[k]) begin
      if (flight_aw[k] < frame_start[2]) begin
        if (k >= flight_b.size() || flight_b[k] + FLIGHT_FREE > frame_start[2]) begin
          fail($sformatf("cube write %0d of frame 0 without its B response %0d cycles before %s", k,
                         FLIGHT_FREE, "frame 2's request, so slot 0 was not FREE for it"));
        end
      end else if (flight_aw[k] < frame_start[3]) begin
        fail($sformatf("cube write into slot %0d in cycle %0d, while frames 0 to 2 were aborted",
                       flight_aw_slot[k], flight_aw[k]));
      end else if (first_write < 0) begin
        first_write = k;
      end
    end
    $display("figure %0d cube writes of frame 0 before frame 1's request, %0d before frame 2's, %s",
             count_before(flight_aw, frame_start[1]), count_before(flight_aw, frame_start[2]),
             $sformatf("the last B response in cycle %0d", last_before(flight_b, frame_start[2])));
    if (first_write < 0 || flight_aw_slot[first_write] != 0) begin
      fail("frame 3 did not write its cube into slot 0");
    end

    // One FRAME_DROPPED for frame 0, and one for frames 1 and 2, whose aborts share a cycle
    foreach (flight_irq[k]) begin
      if (dropped_irq[0] < 0 && flight_irq[k] > frame_start[1] && flight_irq[k] < frame_start[2]) begin
        dropped_irq[0] = k;
      end
      if (dropped_irq[1] < 0 && flight_irq[k] >= frame_start[2] && flight_irq[k] < frame_start[3]) begin
        dropped_irq[1] = k;
      end
    end
    if (dropped_irq[0] < 0 || dropped_irq[1] < 0) begin
      fail("no interrupt between frame 1's and frame 2's request, or none after frame 2's");
    end else begin
      $display("figure interrupts %0d cycles after frame 1's request and %0d after frame 2's",
               flight_irq[dropped_irq[0]] - frame_start[1], flight_irq[dropped_irq[1]] - frame_start[2]);
    end
    $display("figure ERR_STATUS %h in cycle %0d, before frame 2's request", reasons, reasons_read);
    if (reasons_read == 0 || reasons_read >= frame_start[2]) begin
      fail("ERR_STATUS not read between frame 0's and frame 2's abort");
    end else if (!reasons[ERR_ABORT_EARLY_START] || reasons[ERR_ABORT_OVERFLOW]) begin
      fail($sformatf("ERR_STATUS %h after frame 0's abort, expected abort_early_start alone", reasons));
    end

    // Frame 2 overflowed at its chirp 0, which every port started in the cycle of its request
    $fwrite(events_fd, "abort_chirp %0d 2 0 0\n", segment);
  endtask

  function automatic int unsigned count_before(longint unsigned cycles[$], longint unsigned limit);
    int unsigned count = 0;
    foreach (cycles[k]) if (cycles[k] < limit) count++;
    return count;
  endfunction

  function automatic longint unsigned last_before(longint unsigned cycles[$], longint unsigned limit);
    longint unsigned latest = 0;
    foreach (cycles[k]) if (cycles[k] < limit && cycles[k] > latest) latest = cycles[k];
    return latest;
  endfunction
