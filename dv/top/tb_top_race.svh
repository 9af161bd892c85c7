  // COMMIT AGAINST FRAME REQUEST
  // The commit is the access cycle of the CTRL write, and the frame request is the cycle in which
  // the first frame-start beat is accepted. Both are taken in one process with its own count, so
  // their offset does not depend on the order in which the clock processes run.
  localparam int unsigned RACE_LEAD = 8;  // cycles from the frame command to the frame-start beat

  bit              race_monitor = 1'b0;
  longint unsigned race_clock = 0;
  longint unsigned race_commit = 0;
  longint unsigned race_request = 0;
  int unsigned     race_commits = 0;
  int unsigned     race_requests = 0;

  always @(posedge clk) begin
    bit frame_start;
    race_clock++;
    frame_start = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (tvalid[p] && tready[p] && tuser[p][TUSER_FRAME_BIT]) frame_start = 1'b1;
    end
    if (race_monitor && rst_n) begin
      if (psel && penable && pready && pwrite && !pslverr && paddr == REG_CTRL && pwdata[1]) begin
        race_commit = race_clock;
        race_commits++;
      end
      if (frame_start) begin
        if (race_requests == 0) race_request = race_clock;
        race_requests++;
      end
    end
  end

  // Same N and L as the default profile, other Doppler window and threshold
  function automatic void stage_race_profile();
    default_profile();
    staged[5] = cfar_word(1'b1, 1'b0, 1'b0, 1, 1, 8, 2);  // GO, gd 1, td 8
    staged[7] = 32'd192 | 32'd256 << 16;
  endfunction

  // The frame takes the committed profile as it stood before the request's cycle, so a commit in
  // the same cycle or one cycle later leaves it the previous profile.
  task automatic run_commit_race(int offset);
    logic [31:0] previous[PROFILE_WORDS];
    logic [31:0] next[PROFILE_WORDS];
    logic [31:0] other[PROFILE_WORDS];
    int unsigned delay = RACE_LEAD - 1 + offset;
    longint distance;
    // +commit_offset moves the commit to probe other offsets
    if ($value$plusargs("commit_offset=%d", offset)) delay = RACE_LEAD - 1 + offset;
    previous = committed;
    stage_race_profile();
    next = staged;
    for (int k = 0; k < PROFILE_WORDS; k++) reg_write(REG_PROFILE + 16'(4 * k), staged[k]);

    // events carry the profile the frame must get and the one it must not
    committed = (offset < 0) ? next : previous;
    other = (offset < 0) ? previous : next;
    $fwrite(events_fd, "alternative %0d %0d", segment, requests);
    for (int k = 0; k < PROFILE_WORDS; k++) $fwrite(events_fd, " %08h", other[k]);
    $fwrite(events_fd, "\n");

    // The beat goes out RACE_LEAD cycles after the command and the write's access cycle is the
    // second edge after its setup, so the write starts delay cycles after the command.
    for (int p = 0; p < NUM_PORTS; p++) port_skew[p] = RACE_LEAD;
    wait (!handler_busy && !irq);
    race_monitor = 1'b1;
    @(negedge clk);
    fork
      send_frame(0);
      begin
        repeat (delay) @(negedge clk);
        reg_write(REG_CTRL, CTRL_ENABLE | CTRL_COMMIT);
      end
    join
    race_monitor = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) port_skew[p] = 0;
    committed = next;

    distance = longint'(race_commit) - longint'(race_request);
    $fwrite(events_fd, "race %0d 0 offset %0d commit %0d request %0d\n", segment, offset,
            race_commit, race_request);
    $display("figure commit in cycle %0d, frame request in cycle %0d, offset %0d (intended %0d), %s",
             race_commit, race_request, distance, offset,
             (offset < 0) ? "frame expected with the new profile" :
             "frame expected with the previous profile");
    if (race_commits != 1 || race_requests != 1) begin
      fail($sformatf("%0d commits and %0d frame-start cycles seen, expected one each",
                     race_commits, race_requests));
    end else if (distance != longint'(offset)) begin
      fail($sformatf("commit %0d cycles after the frame request, intended %0d", distance, offset));
    end
    for (int k = 0; k < PROFILE_WORDS; k++) begin
      reg_expect(REG_COMMITTED + 16'(4 * k), next[k], "committed profile after the race");
    end
    finish(1, 1);
  endtask

  // RANGE SIZE CHANGE
  // Frame 0 (N = 1024) is followed by frame 1 (N = 256) from the other table banks. The last port
  // lags the others by SIZE_MARGIN cycles less than the skew limit of either frame. Every port
  // keeps its lag across the frame boundary, as one delayed stream would, and frame 1 starts so
  // that its chirp 1 meets the half of frame 0's last chirp SIZE_MARGIN cycles after the half has
  // been read out. Frame 1 is then granted while that chirp is still being read, well inside the
  // idle gap that the change of N needs, so frame 1 must be aborted for overflow and frame 0 must
  // complete. Frame 2 keeps N = 256 and starts after the gap.
  localparam int unsigned SIZE_MARGIN = 96;
  localparam int unsigned SIZE_CHIRPS = NUM_TX * 32;

  // The monitor numbers the chirps of each port from the moment it is armed, across frames, as
  // the chirp buffer does.
  bit              size_monitor = 1'b0;
  int unsigned     size_chirp       [NUM_PORTS];
  longint unsigned size_chirp_start [NUM_PORTS] [int];
  longint unsigned size_chirp_last  [NUM_PORTS] [int];  // beat with TLAST
  int unsigned     size_chirp_beats [NUM_PORTS] [int];

  // An abort raises FRAME_DROPPED, so the first rise of irq_o while abort_watch is set dates it.
  bit              abort_watch = 1'b0;
  bit              abort_irq_level = 1'b0;
  longint unsigned abort_irq = 0;

  always @(posedge clk) begin
    if (size_monitor && rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (tvalid[p] && tready[p]) begin
          if (tuser[p][TUSER_CHIRP_BIT]) begin
            size_chirp_start[p][size_chirp[p]] = cycle;
            size_chirp_beats[p][size_chirp[p]] = 0;
            size_chirp[p]++;
          end
          if (size_chirp[p] > 0) begin
            size_chirp_beats[p][size_chirp[p]-1]++;
            if (tlast[p]) size_chirp_last[p][size_chirp[p]-1] = cycle;
          end
        end
      end
    end
    if (abort_watch && rst_n && irq && !abort_irq_level && abort_irq == 0) abort_irq = cycle;
    abort_irq_level = irq;
  end

  function automatic int unsigned chirp_period_for(int unsigned range_log2);
    return ((NUM_RX << range_log2) / 2) + 176;
  endfunction

  // 2T - A - F for the chirp timing of the testbench
  function automatic int unsigned skew_limit(int unsigned range_log2);
    return 2 * chirp_period_for(range_log2) - (beat_interval << range_log2) -
        ((NUM_RX << range_log2) / 2);
  endfunction

  // Idle gap G = 2F + N + 64 that a change of N needs after a frame of 2^range_log2 points
  function automatic int unsigned gap_after_frame(int unsigned range_log2);
    return 2 * ((NUM_RX << range_log2) / 2) + (1 << range_log2) + 64;
  endfunction

  // The chirp start that overflowed is the last one on any port at or before the interrupt. The
  // chirp is given within the aborted frame, whose chirp 0 is the monitor's first_chirp, and
  // goes to the checker, which passes the chirps closed on every port before it to the model.
  task automatic note_abort_chirp(int frame, int unsigned first_chirp, output int port,
                                  output int chirp, output longint unsigned start);
    port  = -1;
    chirp = -1;
    start = 0;
    if (abort_irq == 0) begin
      fail($sformatf("no interrupt while frame %0d was expected to abort", frame));
      return;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = int'(size_chirp[p]) - 1; c >= 0; c--) begin
        if (size_chirp_start[p][c] <= abort_irq) begin
          if (size_chirp_start[p][c] > start) begin
            start = size_chirp_start[p][c];
            port  = p;
            chirp = c - int'(first_chirp);
          end
          break;
        end
      end
    end
    $fwrite(events_fd, "abort_chirp %0d %0d %0d %0d\n", segment, frame, port, chirp);
    $display("figure frame %0d aborted by its chirp %0d on port %0d, started in cycle %0d, %s", frame,
             chirp, port, start, $sformatf("FRAME_DROPPED raised %0d cycles later", abort_irq - start));
  endtask

  task automatic check_drop_interrupts(int unsigned baseline, int unsigned expected);
    if (dropped_interrupts != baseline + expected) begin
      fail($sformatf("%0d FRAME_DROPPED interrupts, expected %0d", dropped_interrupts - baseline,
                     expected));
    end
  endtask

  task automatic run_size_change();
    int unsigned period_long = chirp_period_for(10);
    int unsigned period_short = chirp_period_for(8);
    int unsigned read_long = (NUM_RX << 10) / 2;
    int unsigned limit = (skew_limit(10) < skew_limit(8)) ? skew_limit(10) : skew_limit(8);
    int unsigned lag = limit - SIZE_MARGIN;
    int unsigned boundary = SIZE_MARGIN;
    int unsigned gap = gap_after_frame(10);
    int unsigned spacing;  // last chirp of frame 0 to the first of frame 1 on one port
    int unsigned interrupts;
    int abort_port;
    int abort_chirp;
    longint unsigned abort_start;
    longint unsigned closed;
    longint unsigned read_done;
    longint unsigned request;
    longint unsigned refill;
    longint unsigned frame_end;
    longint unsigned restart;
    if (NUM_PORTS < 2) $fatal(1, "TEST FAILED the size change needs two ports for the lag");
    // +boundary_margin widens the frame boundary alone
    void'($value$plusargs("boundary_margin=%d", boundary));
    spacing = lag + (beat_interval << 10) + read_long - period_short + boundary;

    // bank 0 for N 1024, bank 1 for N 256
    program_tables(0, 10, 5);
    program_tables(1, 8, 5);
    staged[0] = 32'h5a;
    staged[1] = 32'h7f;
    program_profile();

    size_monitor = 1'b1;
    set_timing(beat_interval, period_long);
    port_skew[NUM_PORTS-1] = lag;
    fork
      send_frame(0);
      begin
        while (!last_beat_cycle.exists(0)) @(posedge clk);
        staged[0] = 32'h58;
        staged[1] = 32'h1f;
        staged[8] = 32'hf;
        program_profile();
      end
    join

    // send_frame returns when the last port is done, lag + period_long after port 0 started its
    // last chirp
    set_timing(beat_interval, period_short);
    for (int p = 0; p < NUM_PORTS; p++) port_skew[p] = spacing - lag - period_long;
    port_skew[NUM_PORTS-1] = spacing - period_long;
    expect_abort(1);
    interrupts = dropped_interrupts;
    abort_irq = 0;
    abort_watch = 1'b1;
    send_frame(1);
    abort_watch = 1'b0;
    check_drop_interrupts(interrupts, 1);

    // frame 2 keeps N = 256 and waits G of the larger size after frame 1's last beat
    for (int p = 0; p < NUM_PORTS; p++) port_skew[p] = 0;
    while (cycle < last_beat_cycle[1] + gap) @(negedge clk);
    send_frame(2);
    finish(2, 1, 1);
    check_abort_bits(32'h1 << ERR_ABORT_OVERFLOW);
    size_monitor = 1'b0;

    // timing at the ports
    closed = 0;
    request = 0;
    frame_end = 0;
    restart = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!size_chirp_last[p].exists(SIZE_CHIRPS - 1) || !size_chirp_start[p].exists(SIZE_CHIRPS + 1) ||
          !size_chirp_last[p].exists(2 * SIZE_CHIRPS - 1) || !size_chirp_start[p].exists(2 * SIZE_CHIRPS))
      begin
        fail($sformatf("port %0d: chirps around the frame boundaries not seen", p));
        return;
      end
      if (size_chirp_last[p][SIZE_CHIRPS-1] > closed) closed = size_chirp_last[p][SIZE_CHIRPS-1];
      if (request == 0 || size_chirp_start[p][SIZE_CHIRPS] < request) begin
        request = size_chirp_start[p][SIZE_CHIRPS];
      end
      if (size_chirp_last[p][2*SIZE_CHIRPS-1] > frame_end) begin
        frame_end = size_chirp_last[p][2*SIZE_CHIRPS-1];
      end
      if (restart == 0 || size_chirp_start[p][2*SIZE_CHIRPS] < restart) begin
        restart = size_chirp_start[p][2*SIZE_CHIRPS];
      end
    end
    read_done = closed + longint'(read_long);
    refill = size_chirp_start[0][SIZE_CHIRPS+1];
    $display("figure lag %0d cycles in frame 0 and %0d in frame 1, skew limit %0d",
             size_chirp_start[NUM_PORTS-1][0] - size_chirp_start[0][0],
             size_chirp_start[NUM_PORTS-1][SIZE_CHIRPS] - size_chirp_start[0][SIZE_CHIRPS], limit);
    $display("figure frame 0 last chirp closed in cycle %0d, read out by %0d; %s", closed, read_done,
             $sformatf("frame 1 requested in cycle %0d, its chirp 1 starts in %0d (%0d after)",
                       request, refill, longint'(refill) - longint'(read_done)));
    $display("figure frame 1 requested %0d cycles after frame 0's last beat on every port, gap %0d",
             request - closed, gap);
    $display("figure frame 2 requested %0d cycles after frame 1's last beat on every port, gap %0d",
             restart - frame_end, gap);
    if (size_chirp_start[NUM_PORTS-1][SIZE_CHIRPS] - size_chirp_start[0][SIZE_CHIRPS] != longint'(lag) ||
        size_chirp_start[NUM_PORTS-1][0] - size_chirp_start[0][0] != longint'(lag)) begin
      fail("the last port did not lag by the intended skew in both frames");
    end
    if (request >= read_done) fail("frame 1 was requested after frame 0's last chirp was read out");
    if (refill <= read_done) fail("frame 1 chirp 1 starts before frame 0's last chirp is read out");
    if (request - closed >= longint'(gap)) fail("frame 1 does not break the idle gap");
    if (restart - frame_end < longint'(gap)) fail("frame 2 starts inside the idle gap");

    note_abort_chirp(1, SIZE_CHIRPS, abort_port, abort_chirp, abort_start);
    if (abort_chirp < 0 || abort_chirp >= int'(SIZE_CHIRPS)) begin
      fail($sformatf("the abort came at chirp %0d counted from frame 1, not inside frame 1", abort_chirp));
    end
  endtask

  // OVERFLOW AT THE NEXT FRAME
  // Frames A and B have the same N and follow one another on every port. The last port lags
  // NEXT_MARGIN cycles inside the skew limit until A's chirp g-2 (g is A's last chirp), whose
  // period it stretches by twice that, so A's last two chirps and B lag NEXT_MARGIN cycles past
  // the limit. B's chirp 0 on port 0, chirp g+1 across frames, then finds the half of A's chirp
  // g-1 not yet read out, which must abort B while A completes. A and B go out as one command of
  // twice the chirps, with the frame-start bit on B's chirp 0. Frame C starts after the idle gap.
  localparam int unsigned NEXT_MARGIN = 96;

  task automatic run_overflow_next_frame();
    int unsigned range_log2 = committed[0][3:0];
    int unsigned chirps = NUM_TX << committed[0][7:4];
    int unsigned read_time = (NUM_RX << range_log2) / 2;
    int unsigned limit = 2 * chirp_period - (beat_interval << range_log2) - read_time;
    int unsigned lag = limit - NEXT_MARGIN;
    int unsigned stretch = 2 * NEXT_MARGIN;
    int unsigned gap = gap_after_frame(range_log2);
    int unsigned last = NUM_PORTS - 1;
    int unsigned interrupts;
    int unsigned lag_errors;
    int unsigned intended;
    int abort_port;
    int abort_chirp;
    logic [31:0] status;
    longint unsigned abort_start;
    longint unsigned next_start;
    longint unsigned read_done;
    longint unsigned frame_end;
    longint unsigned restart;
    if (NUM_PORTS < 2) $fatal(1, "TEST FAILED the overflow needs a lagging port");

    size_monitor = 1'b1;
    port_skew[last] = lag;
    for (int p = 0; p < NUM_PORTS; p++) fault_restart[p][g_xcvr[0].u_xcvr.fault_key(0, chirps)] = 1'b1;
    expect_abort(1);
    wait (!handler_busy && !irq);
    interrupts = dropped_interrupts;
    fork
      send_frame(0, 2 * chirps);
      begin
        wait (size_chirp[0] == chirps);
        abort_irq = 0;
        abort_watch = 1'b1;
        wait (size_chirp[0] == chirps + 1);
        note_request();
      end
      begin
        // The transceiver model reads its chirp period after each chirp's beats, so the stretch
        // is written into the model for one chirp instead of through the frame command.
        wait (size_chirp[last] == chirps - 2);
        g_xcvr[NUM_PORTS-1].u_xcvr.chirp_period = chirp_period + stretch;
        wait (size_chirp[last] == chirps - 1);
        g_xcvr[NUM_PORTS-1].u_xcvr.chirp_period = chirp_period;
      end
    join
    abort_watch = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_skew[p] = 0;
      fault_restart[p].delete();
    end

    // lag and boundary at the ports
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!size_chirp_start[p].exists(2 * chirps - 1) || !size_chirp_last[p].exists(2 * chirps - 1)) begin
        fail($sformatf("port %0d: chirps of frames A and B not seen", p));
        return;
      end
    end
    lag_errors = 0;
    for (int c = 0; c <= int'(chirps); c++) begin
      intended = (c < int'(chirps) - 2) ? lag : lag + stretch;
      if (size_chirp_start[last][c] - size_chirp_start[0][c] != longint'(intended)) lag_errors++;
    end
    next_start = size_chirp_start[0][chirps];
    read_done = size_chirp_last[last][chirps-2] + longint'(read_time);
    $display("figure lag %0d cycles on A's chirps 0 to %0d, %0d on chirps %0d and %0d and on B, %s",
             size_chirp_start[last][0] - size_chirp_start[0][0], chirps - 3,
             size_chirp_start[last][chirps-2] - size_chirp_start[0][chirps-2], chirps - 2, chirps - 1,
             $sformatf("skew limit %0d", limit));
    $display("figure port %0d closed A's chirp %0d in cycle %0d, read out by %0d; %s", last,
             chirps - 2, size_chirp_last[last][chirps-2], read_done,
             $sformatf("B's chirp 0 starts on port 0 in cycle %0d, %0d cycles before", next_start,
                       read_done - next_start));
    $display("figure port %0d sent A's chirps %0d and %0d with %0d and %0d beats, %s", last,
             chirps - 2, chirps - 1, size_chirp_beats[last][chirps-2], size_chirp_beats[last][chirps-1],
             $sformatf("TLAST in cycles %0d and %0d, and B's frame start in cycle %0d",
                       size_chirp_last[last][chirps-2], size_chirp_last[last][chirps-1],
                       size_chirp_start[last][chirps]));
    if (lag_errors != 0) fail($sformatf("%0d chirps with a lag other than the intended one", lag_errors));
    if (next_start >= read_done) fail("B's chirp 0 starts after A's chirp g-1 is read out");
    for (int c = int'(chirps) - 2; c < int'(chirps); c++) begin
      if (size_chirp_beats[last][c] != (1 << range_log2) ||
          size_chirp_last[last][c] != size_chirp_start[last][c] + (beat_interval << range_log2) -
          beat_interval) begin
        fail($sformatf("port %0d did not deliver A's chirp %0d whole", last, c));
      end
    end
    note_abort_chirp(1, chirps, abort_port, abort_chirp, abort_start);
    if (abort_port != 0 || abort_chirp != 0) begin
      fail($sformatf("B aborted at its chirp %0d on port %0d, expected its chirp 0 on port 0",
                     abort_chirp, abort_port));
    end
    check_drop_interrupts(interrupts, 1);

    // Every port has finished A and B, so the ingress has no open frame.
    while (cycle < last_beat_cycle[0] + gap) @(negedge clk);
    reg_read(REG_STATUS, status);
    if (status[6]) fail($sformatf("STATUS %h after B's last beat, INGRESS_BUSY still set", status));
    send_frame(2);
    frame_end = 0;
    restart = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (size_chirp_last[p][2*chirps-1] > frame_end) frame_end = size_chirp_last[p][2*chirps-1];
      if (restart == 0 || size_chirp_start[p][2*chirps] < restart) restart = size_chirp_start[p][2*chirps];
    end
    $display("figure frame C requested %0d cycles after B's last beat on every port, gap %0d",
             restart - frame_end, gap);
    if (restart - frame_end < longint'(gap)) fail("frame C starts inside the idle gap");
    finish(2, 1, 1);
    check_abort_bits(32'h1 << ERR_ABORT_OVERFLOW);
    size_monitor = 1'b0;
  endtask

  // ENABLE AND SLOT RELEASE AGAINST FRAME REQUEST
  // A frame is granted or refused as CTRL.ENABLE and the slots stand in the cycle of its request,
  // so a CTRL write after that cycle must not change the answer. A slot freed by its header's B
  // response reads FREE from SLOT_FREE_LATENCY cycles after the handshake. The monitor takes the
  // request, the access cycle of every CTRL write, the first B response on the point-cloud ID
  // after a release and the setup cycle of the first STATUS read, all from one count.
  localparam int unsigned REFUSED_CHIRPS = 2;  // a refused frame is cut short, its beats are discarded
  localparam int unsigned GRANT_SETTLE = 40;  // cycles from the raced event to the register reads
  localparam int          SLOT_FREE_LATENCY = 5;  // header B handshake to the slot reading FREE
  localparam logic [31:0] REFUSAL_BITS = 32'h7 << ERR_INVALID_CONFIG;

  bit              grant_monitor = 1'b0;
  bit              grant_release = 1'b0;
  longint unsigned grant_clock = 0;
  longint unsigned grant_request = 0;
  longint unsigned grant_event = 0;
  longint unsigned grant_status = 0;
  int unsigned     grant_requests = 0;
  int unsigned     grant_events = 0;
  int unsigned     grant_status_reads = 0;

  always @(posedge clk) begin
    bit frame_start;
    grant_clock++;
    frame_start = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (tvalid[p] && tready[p] && tuser[p][TUSER_FRAME_BIT]) frame_start = 1'b1;
    end
    if (grant_monitor && rst_n) begin
      if (psel && penable && pready && pwrite && paddr == REG_CTRL) begin
        grant_event = grant_clock;
        grant_events++;
      end
      if (grant_release && bvalid && bready && bid == AXI_ID_W'(WR_PCLOUD)) begin
        grant_event = grant_clock;
        grant_events++;
        grant_release = 1'b0;
      end
      if (psel && !penable && paddr == REG_STATUS) begin
        if (grant_status_reads == 0) grant_status = grant_clock;
        grant_status_reads++;
      end
      if (frame_start) begin
        if (grant_requests == 0) grant_request = grant_clock;
        grant_requests++;
      end
    end
  end

  function automatic int unsigned slot_state(logic [31:0] status, int unsigned slot);
    return (slot == 0) ? int'(status[2:1]) : int'(status[4:3]);
  endfunction

  // One frame request with a CTRL write that toggles ENABLE, or with the release of the parked
  // header B response, offset cycles after it. A granted frame is sent whole and must take the
  // given slot. A refused one is cut short and must set the given reason bit. With a released
  // header, slot is the slot it frees, and a STATUS read set up in the request's cycle must show
  // that slot as the grant saw it.
  task automatic grant_race(string name, int frame, bit release_header, int offset,
                            bit expect_grant, int unsigned slot, int unsigned reason);
    logic [31:0] dropped_before;
    logic [31:0] dropped;
    logic [31:0] status;
    logic [31:0] number;
    logic [31:0] error_status;
    logic [31:0] beat_status;
    int unsigned interrupts_before;
    int unsigned delay;
    bit observed_grant;
    longint distance;
    string event_name = release_header ? "header B response" :
        enabled ? "ENABLE cleared" : "ENABLE set";

    // +enable_shift and +slot_shift move the raced events later, to probe the block's own latency
    int shift = 0;
    if (release_header) void'($value$plusargs("slot_shift=%d", shift));
    else void'($value$plusargs("enable_shift=%d", shift));
    offset += shift;

    // The CTRL write's access cycle and the released B response both come on the second edge
    // after the call.
    delay = RACE_LEAD - 1 + offset;

    // The handler is held off until the raced event, so that an interrupt cannot delay the write.
    wait (!handler_busy && !irq);
    handler_enable = 1'b0;
    wait (!handler_busy);
    reg_write(REG_ERR_STATUS, REFUSAL_BITS);
    reg_read(REG_FRAMES_DROPPED, dropped_before);
    interrupts_before = dropped_interrupts;
    refuse_next = release_header && !expect_grant;
    for (int p = 0; p < NUM_PORTS; p++) port_skew[p] = RACE_LEAD;
    grant_requests = 0;
    grant_events = 0;
    grant_status_reads = 0;
    grant_release = 1'b0;
    drop_race = 1'b1;
    grant_monitor = 1'b1;
    @(negedge clk);
    fork
      send_frame(frame, expect_grant ? -1 : int'(REFUSED_CHIRPS));
      begin
        if (release_header) begin
          // The read is called RACE_LEAD cycles after the frame command, so its setup cycle is the
          // request's.
          fork
            begin
              repeat (delay) @(negedge clk);
              grant_release = 1'b1;
              u_mem.release_write();
            end
            begin
              repeat (RACE_LEAD) @(negedge clk);
              reg_read(REG_STATUS, beat_status);
            end
          join
        end else begin
          repeat (delay) @(negedge clk);
          reg_write(REG_CTRL, enabled ? 32'h0 : CTRL_ENABLE);
          enabled = !enabled;
        end
        handler_enable = 1'b1;
        repeat (GRANT_SETTLE) @(posedge clk);
        grant_monitor = 1'b0;
        reg_read(REG_FRAMES_DROPPED, dropped);
        reg_read(REG_STATUS, status);
        reg_read(REG_FRAME_NUM, number);
        reg_read(REG_ERR_STATUS, error_status);
        observed_grant = (dropped == dropped_before);
        distance = longint'(grant_event) - longint'(grant_request);
        $display("figure %s: request in cycle %0d, %s in cycle %0d, offset %0d (intended %0d)",
                 name, grant_request, event_name, grant_event, distance, offset);
        $display("figure %s: frame %s, expected %s; FRAMES_DROPPED %0d to %0d, FRAME_NUM %0d, %s",
                 name, observed_grant ? "granted" : "refused", expect_grant ? "granted" : "refused",
                 dropped_before, dropped, number[15:0],
                 $sformatf("STATUS %h, ERR_STATUS %h", status, error_status));
        $fwrite(events_fd, "grant_race %0d %s offset %0d expected %0d observed %0d\n", segment, name,
                distance, expect_grant, observed_grant);
        if (grant_requests != 1 || grant_events != 1) begin
          fail($sformatf("%s: %0d frame-start cycles and %0d raced events seen, expected one each",
                         name, grant_requests, grant_events));
        end else if (distance != longint'(offset)) begin
          fail($sformatf("%s: %s %0d cycles after the frame request, intended %0d", name, event_name,
                         distance, offset));
        end
        if (release_header) begin
          int unsigned seen = expect_grant ? SLOT_FREE : SLOT_BACK;
          $display("figure %s: STATUS %h in the request cycle", name, beat_status);
          if (grant_status != grant_request) begin
            fail($sformatf("%s: STATUS read set up %0d cycles after the frame request, intended 0",
                           name, longint'(grant_status) - longint'(grant_request)));
          end else if (slot_state(beat_status, slot) != seen) begin
            fail($sformatf("%s: STATUS %h in the request cycle, expected slot %0d %s", name,
                           beat_status, slot, expect_grant ? "FREE" : "BACK"));
          end
        end
        if (observed_grant != expect_grant) begin
          fail($sformatf("%s: frame %s, expected %s", name, observed_grant ? "granted" : "refused",
                         expect_grant ? "granted" : "refused"));
        end else if (expect_grant) begin
          if (number[15:0] != 16'(frame) || slot_state(status, slot) != 1) begin
            fail($sformatf("%s: FRAME_NUM %0d and STATUS %h, expected frame %0d in slot %0d FRONT",
                           name, number[15:0], status, frame, slot));
          end
          if ((error_status & REFUSAL_BITS) != 0) begin
            fail($sformatf("%s: ERR_STATUS %h after a grant", name, error_status));
          end
        end else begin
          if (dropped != dropped_before + 1 || (error_status & REFUSAL_BITS) != 32'h1 << reason) begin
            fail($sformatf("%s: FRAMES_DROPPED %0d to %0d, ERR_STATUS %h, expected one refusal %s",
                           name, dropped_before, dropped, error_status,
                           $sformatf("with bit %0d alone of the refusal bits", reason)));
          end
          for (int waited = 0; dropped_interrupts == interrupts_before; waited++) begin
            @(posedge clk);
            if (waited == 2000) begin
              fail($sformatf("%s: no FRAME_DROPPED interrupt", name));
              break;
            end
          end
        end
        drop_race = 1'b0;
      end
    join
    for (int p = 0; p < NUM_PORTS; p++) port_skew[p] = 0;
  endtask

  // Both slots must be held, the given one by its frame's header waiting in memory.
  task automatic wait_parked(int unsigned slot);
    logic [31:0] status;
    for (int waited = 0; !u_mem.parked_waiting() && waited < 1_000_000; waited++) @(posedge clk);
    reg_read(REG_STATUS, status);
    if (!u_mem.parked_waiting() || slot_state(status, slot) != 2 || slot_state(status, 1 - slot) == 0)
    begin
      fail($sformatf("STATUS %h, parked header %0d, expected slot %0d BACK on its header and %s",
                     status, u_mem.parked_waiting(), slot, "the other slot taken"));
    end
  endtask

  task automatic expect_free(int unsigned slot);
    logic [31:0] status;
    reg_read(REG_STATUS, status);
    if (slot_state(status, slot) != 0) begin
      fail($sformatf("STATUS %h, slot %0d not FREE after its header B response", status, slot));
    end
  endtask

  // ENABLE is cleared 0, 1 and 2 cycles after the request of a frame that must be granted, and
  // set as many cycles after the request of one that must be refused. The header B responses of
  // frames 0 and 1, each the last condition for its slot to become FREE, are held until the other
  // slot is taken. Frame 0's is released one cycle too late for the next request, which must be
  // refused, and frame 1's just in time, so that frame 3 takes slot 1.
  task automatic run_enable_race();
    u_mem.park_write(AXI_ID_W'(WR_PCLOUD), RING_BASE);

    grant_race("enable_cleared_0", 0, 1'b0, 0, 1'b1, 0, 0);
    grant_race("enable_set_0", 100, 1'b0, 0, 1'b0, 0, ERR_DISABLED);
    grant_race("enable_cleared_1", 1, 1'b0, 1, 1'b1, 1, 0);
    enable();
    wait_parked(0);
    grant_race("slot_freed_late", 101, 1'b1, 1 - SLOT_FREE_LATENCY, 1'b0, 0, ERR_NO_FREE_SLOT);
    expect_free(0);

    // Frame 1's header follows frame 0's records in the ring. It must start a beat, or the
    // parked burst would not be the header alone.
    wait_frames(1, 500_000);
    wait (!handler_busy);
    if (ring_read[4:0] != 0) begin
      fail($sformatf("frame 1 header at ring offset %h, not on a beat", ring_read[30:0]));
    end
    u_mem.park_write(AXI_ID_W'(WR_PCLOUD), RING_BASE + addr_t'(ring_read[30:0]));

    disable_block();
    grant_race("enable_set_1", 102, 1'b0, 1, 1'b0, 0, ERR_DISABLED);
    grant_race("enable_cleared_2", 2, 1'b0, 2, 1'b1, 0, 0);
    enable();
    wait_parked(1);
    grant_race("slot_freed_in_time", 3, 1'b1, -SLOT_FREE_LATENCY, 1'b1, 1, 0);

    wait_frames(3, 500_000);
    disable_block();
    grant_race("enable_set_2", 104, 1'b0, 2, 1'b0, 0, ERR_DISABLED);
    finish(4, 5);
  endtask

  // BOTH ABORT REASONS
  // The last port lags by a chirp period plus BOTH_OFFSET cycles and starts the next frame on its
  // chirp 1, which aborts the frame early, in the cycle in which the other ports start chirp 2 into
  // the chirp-buffer half that the lagging port's chirp 0 still holds, which aborts it by overflow.
  // ENABLE is cleared first, so the new frame is refused and the other ports join it with a frame
  // start on their chirp 3. A good frame follows.
  localparam int BOTH_OFFSET = 0;  // frame start on the last port less the overflowing chirp start
  localparam int unsigned BOTH_CHIRPS = 4;

  bit              both_monitor = 1'b0;
  longint unsigned both_clock = 0;
  int unsigned     both_chirps[NUM_PORTS];
  longint unsigned both_overflow = 0;
  longint unsigned both_restart = 0;

  always @(posedge clk) begin
    both_clock++;
    if (both_monitor && rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (tvalid[p] && tready[p] && tuser[p][TUSER_CHIRP_BIT]) begin
          if (p == 0 && both_chirps[p] == 2) both_overflow = both_clock;
          if (p == NUM_PORTS - 1 && both_chirps[p] == 1 && tuser[p][TUSER_FRAME_BIT]) begin
            both_restart = both_clock;
          end
          both_chirps[p]++;
        end
      end
    end
  end

  task automatic run_abort_both_reasons();
    int offset = BOTH_OFFSET;
    logic [31:0] value;
    longint distance;
    if (NUM_PORTS < 2) $fatal(1, "TEST FAILED both abort reasons need a lagging port");
    void'($value$plusargs("abort_offset=%d", offset));

    reg_write(REG_ERR_STATUS, 32'hffff_ffff);
    port_skew[NUM_PORTS-1] = int'(chirp_period) + offset;
    fault_restart[NUM_PORTS-1][g_xcvr[0].u_xcvr.fault_key(0, 1)] = 1'b1;
    for (int p = 0; p < NUM_PORTS - 1; p++) fault_restart[p][g_xcvr[0].u_xcvr.fault_key(0, 3)] = 1'b1;
    $fwrite(events_fd, "skew %0d limit %0d\n", port_skew[NUM_PORTS-1],
            2 * chirp_period - (beat_interval << 7) - (128 * NUM_RX / 2));
    expect_abort(0);
    foreach (both_chirps[p]) both_chirps[p] = 0;
    both_monitor = 1'b1;
    fork
      send_frame(0, BOTH_CHIRPS);
      begin
        repeat (chirp_period) @(negedge clk);
        disable_block();
        note_request();
      end
    join
    both_monitor = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_skew[p] = 0;
      fault_restart[p].delete();
    end

    distance = longint'(both_restart) - longint'(both_overflow);
    $display("figure port 0 starts chirp 2 in cycle %0d, port %0d starts the next frame in cycle %0d, %s",
             both_overflow, NUM_PORTS - 1, both_restart,
             $sformatf("offset %0d (intended %0d)", distance, offset));
    if (both_overflow == 0 || both_restart == 0 || distance != longint'(offset)) begin
      fail("the frame start and the overflowing chirp start were not at the intended offset");
    end
    reg_read(REG_ERR_STATUS, value);
    $display("figure ERR_STATUS %h after the abort: abort_early_start %0d, abort_overflow %0d",
             value, value[ERR_ABORT_EARLY_START], value[ERR_ABORT_OVERFLOW]);
    reg_read(REG_FRAMES_ABORTED, value);
    if (value != 1) fail($sformatf("FRAMES_ABORTED %0d after the abort, expected 1", value));

    enable();
    send_frame(1);
    finish(1, 2, 1);
    check_abort_bits(32'h1 << ERR_ABORT_EARLY_START | 32'h1 << ERR_ABORT_OVERFLOW);
    reg_read(REG_ERR_STATUS, value);
    if (!value[ERR_DISABLED]) fail($sformatf("ERR_STATUS %h, the refused frame did not set disabled", value));
  endtask
