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
  // been read out. Frame 1 is then granted while that chirp is still being read.
  localparam int unsigned SIZE_MARGIN = 96;
  localparam int unsigned SIZE_CHIRPS = NUM_TX * 32;

  bit              size_monitor = 1'b0;
  int unsigned     size_chirp       [NUM_PORTS];
  longint unsigned size_chirp_start [NUM_PORTS] [int];
  longint unsigned size_chirp_last  [NUM_PORTS] [int];  // beat with TLAST

  always @(posedge clk) begin
    if (size_monitor && rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (tvalid[p] && tready[p]) begin
          if (tuser[p][TUSER_CHIRP_BIT]) begin
            size_chirp_start[p][size_chirp[p]] = cycle;
            size_chirp[p]++;
          end
          if (tlast[p]) size_chirp_last[p][size_chirp[p]-1] = cycle;
        end
      end
    end
  end

  function automatic int unsigned chirp_period_for(int unsigned range_log2);
    return ((NUM_RX << range_log2) / 2) + 176;
  endfunction

  // 2T - A - F for the chirp timing of the testbench
  function automatic int unsigned skew_limit(int unsigned range_log2);
    return 2 * chirp_period_for(range_log2) - (beat_interval << range_log2) -
        ((NUM_RX << range_log2) / 2);
  endfunction

  task automatic run_size_change();
    int unsigned period_long = chirp_period_for(10);
    int unsigned period_short = chirp_period_for(8);
    int unsigned read_long = (NUM_RX << 10) / 2;
    int unsigned limit = (skew_limit(10) < skew_limit(8)) ? skew_limit(10) : skew_limit(8);
    int unsigned lag = limit - SIZE_MARGIN;
    int unsigned boundary = SIZE_MARGIN;
    int unsigned spacing;  // last chirp of frame 0 to the first of frame 1 on one port
    longint unsigned closed;
    longint unsigned read_done;
    longint unsigned request;
    longint unsigned refill;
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
    send_frame(1);
    for (int p = 0; p < NUM_PORTS; p++) port_skew[p] = 0;
    finish(2, 1);
    check_abort_bits(32'h0);
    size_monitor = 1'b0;

    // timing at the ports
    closed = 0;
    request = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!size_chirp_last[p].exists(SIZE_CHIRPS - 1) || !size_chirp_start[p].exists(SIZE_CHIRPS + 1))
      begin
        fail($sformatf("port %0d: chirps around the frame boundary not seen", p));
        return;
      end
      if (size_chirp_last[p][SIZE_CHIRPS-1] > closed) closed = size_chirp_last[p][SIZE_CHIRPS-1];
      if (request == 0 || size_chirp_start[p][SIZE_CHIRPS] < request) begin
        request = size_chirp_start[p][SIZE_CHIRPS];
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
    if (size_chirp_start[NUM_PORTS-1][SIZE_CHIRPS] - size_chirp_start[0][SIZE_CHIRPS] != longint'(lag) ||
        size_chirp_start[NUM_PORTS-1][0] - size_chirp_start[0][0] != longint'(lag)) begin
      fail("the last port did not lag by the intended skew in both frames");
    end
    if (request >= read_done) fail("frame 1 was requested after frame 0's last chirp was read out");
    if (refill <= read_done) fail("frame 1 chirp 1 starts before frame 0's last chirp is read out");
  endtask
