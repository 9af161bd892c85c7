  // RANGE SIZE CHANGES AT THE GAP
  // A chain of frames of L = 32 whose N changes from one frame to the next. Each new frame's first
  // frame-start beat comes exactly G = 2 * F_old + N_old + 64 cycles after the old frame's last
  // beat on every port, with F = N * NUM_RX / 2. Every port sends chirps at the frame's period T,
  // and the last port lags the others by the skew limit 2T - A - F - 16 of the frame, with
  // A = N * beat_interval. +gap_sizes lists the N of each frame and +gap_periods the T of each, as
  // decimal numbers separated by commas. Each frame takes its range window from a table bank of its
  // own size: a bank that already holds the size, or else the bank that the frame before does not
  // use, written again once the last frame that used it is done. The next frame's tables and
  // profile are set up while the frame before streams, after its request.
  localparam int unsigned GAP_LOOPS_LOG2 = 5;
  localparam int unsigned GAP_CHIRPS = NUM_TX << GAP_LOOPS_LOG2;
  localparam int unsigned GAP_KEY = 4096;  // frame * GAP_KEY + chirp

  int unsigned     gap_lag_margin = 0;

  bit              gap_monitor = 1'b0;
  longint unsigned gap_clock = 0;
  int              gap_frame       [NUM_PORTS];  // frame-start beats seen on the port, less one
  int unsigned     gap_chirp       [NUM_PORTS];  // chirp starts of the port's frame so far
  longint unsigned gap_start       [NUM_PORTS] [int];  // chirp start, keyed by frame and chirp
  longint unsigned gap_last        [NUM_PORTS] [int];  // last accepted beat of each frame
  int unsigned     gap_chirps      [NUM_PORTS] [int];  // chirp starts of each frame

  // Every port ends a frame at its last beat instead of idling to the end of the last chirp
  // period, so that the next frame can start G cycles after that beat at any chirp period.
  bit              gap_tail_idle = 1'b1;
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_gap_tail
    always @(gap_tail_idle) g_xcvr[p].u_xcvr.tail_idle = gap_tail_idle;
  end

  // One process counts the cycles and takes the beats, so every figure comes from one count. A
  // rise of irq is printed, so that an abort can be placed against the chirp starts.
  bit              gap_irq = 1'b0;
  always @(posedge clk) begin
    gap_clock++;
    if (gap_monitor && rst_n && irq && !gap_irq) $display("tb_top: irq rises at cycle %0d", gap_clock);
    gap_irq = irq;
    if (gap_monitor && rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (tvalid[p] && tready[p]) begin
          if (tuser[p][TUSER_FRAME_BIT]) begin
            gap_frame[p]++;
            gap_chirp[p] = 0;
          end
          if (gap_frame[p] >= 0) begin
            if (tuser[p][TUSER_CHIRP_BIT]) begin
              gap_start[p][gap_frame[p]*GAP_KEY+int'(gap_chirp[p])] = gap_clock;
              gap_chirp[p]++;
              gap_chirps[p][gap_frame[p]] = gap_chirp[p];
            end
            gap_last[p][gap_frame[p]] = gap_clock;
          end
        end
      end
    end
  end

  // Decimal numbers separated by commas
  function automatic void parse_list(string text, ref int unsigned values[$]);
    int unsigned value = 0;
    bit digits = 1'b0;
    values.delete();
    for (int k = 0; k <= text.len(); k++) begin
      byte c = (k < text.len()) ? text.getc(k) : 8'h2c;
      if (c >= "0" && c <= "9") begin
        value = value * 10 + int'(c) - int'("0");
        digits = 1'b1;
      end else if (c == ",") begin
        if (digits) values.push_back(value);
        value  = 0;
        digits = 1'b0;
      end else begin
        $fatal(1, "TEST FAILED bad character in the list %s", text);
      end
    end
  endfunction

  function automatic int unsigned gap_read_time(int unsigned range_log2);
    return (NUM_RX << range_log2) / 2;
  endfunction

  // 2T - A - F - 16, with A = N * beat_interval and 16 cycles of read pipeline
  function automatic int unsigned gap_skew_limit(int unsigned range_log2, int unsigned period);
    return 2 * period - (beat_interval << range_log2) - gap_read_time(range_log2) - 16;
  endfunction

  // The profile of one frame: its N, L = 32, range_scale on the first n_log2 - 3 stages and every
  // table from the given bank.
  function automatic void stage_gap_profile(int unsigned range_log2, int unsigned bank);
    default_profile();
    staged[0] = 32'(GAP_LOOPS_LOG2) << 4 | 32'(range_log2);
    staged[1] = (32'h1 << (range_log2 - 3)) - 1;
    staged[8] = (bank != 0) ? 32'hf : 32'h0;
  endfunction

  // Tables and profile of frame f, once the frame before has been requested
  task automatic prepare_gap_frame(int f, int unsigned range_log2, int unsigned bank, bit rewrite,
                                   int wait_for);
    if (f > 0) begin
      while (gap_frame[0] < f - 1) @(posedge clk);
    end
    if (rewrite) begin
      if (wait_for >= 0) wait_frames(wait_for + 1, 6_000_000);
      program_tables(bank, range_log2, GAP_LOOPS_LOG2);
    end
    stage_gap_profile(range_log2, bank);
    program_profile();
  endtask

  task automatic run_size_gap();
    string text;
    int unsigned sizes[$];
    int unsigned periods[$];
    int unsigned range_log2[$];
    int unsigned lag[$];
    int unsigned bank_of[$];
    bit rewrite[$];
    int wait_for[$];
    int bank_size[2] = '{7, -1};  // range sizes (log2) in the banks, bank 0 as the test start left it
    int last_user[2] = '{-1, -1};
    int frames;
    longint unsigned request[$];
    // +lag_margin moves the last port that many cycles inside the skew limit, for probes
    void'($value$plusargs("lag_margin=%d", gap_lag_margin));

    if (!$value$plusargs("gap_sizes=%s", text)) $fatal(1, "TEST FAILED +gap_sizes missing");
    parse_list(text, sizes);
    if (!$value$plusargs("gap_periods=%s", text)) $fatal(1, "TEST FAILED +gap_periods missing");
    parse_list(text, periods);
    frames = sizes.size();
    if (frames < 2 || periods.size() != frames) begin
      $fatal(1, "TEST FAILED %0d sizes and %0d periods", frames, periods.size());
    end
    if (staged[0][3:0] != 4'd7) $fatal(1, "TEST FAILED bank 0 does not hold N = 128 at the start");

    // Sizes, skews and banks of every frame
    for (int f = 0; f < frames; f++) begin
      int unsigned n_log2 = $clog2(sizes[f]);
      int b;
      if ((1 << n_log2) != sizes[f] || sizes[f] < RANGE_MIN || sizes[f] > RANGE_MAX) begin
        $fatal(1, "TEST FAILED frame %0d: N %0d not a range size of the build", f, sizes[f]);
      end
      range_log2.push_back(n_log2);
      if (periods[f] < gap_read_time(n_log2) || periods[f] < (beat_interval << n_log2)) begin
        $fatal(1, "TEST FAILED frame %0d: T %0d below F %0d or A %0d", f, periods[f],
               gap_read_time(n_log2), beat_interval << n_log2);
      end
      lag.push_back((NUM_PORTS > 1) ? gap_skew_limit(n_log2, periods[f]) - gap_lag_margin : 0);
      b = (bank_size[0] == int'(n_log2)) ? 0 : (bank_size[1] == int'(n_log2)) ? 1 : -1;
      if (b >= 0) begin
        rewrite.push_back(1'b0);
        wait_for.push_back(-1);
      end else begin
        b = (f == 0) ? 0 : 1 - int'(bank_of[f-1]);
        rewrite.push_back(1'b1);
        wait_for.push_back(last_user[b]);
        bank_size[b] = n_log2;
      end
      bank_of.push_back(b);
      last_user[b] = f;
    end

    reg_write(REG_ERR_STATUS, 32'hffff_ffff);
    foreach (gap_frame[p]) gap_frame[p] = -1;
    gap_tail_idle = 1'b0;
    gap_monitor = 1'b1;
    prepare_gap_frame(0, range_log2[0], bank_of[0], rewrite[0], wait_for[0]);

    for (int f = 0; f < frames; f++) begin
      longint target;
      set_timing(beat_interval, periods[f]);
      @(negedge clk);
      if (f == 0) begin
        target = longint'(gap_clock) + 8;
      end else begin
        longint unsigned closed = 0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (gap_last[p][f-1] > closed) closed = gap_last[p][f-1];
        end
        target = longint'(closed) + longint'(gap_after_frame(range_log2[f-1]));
      end
      // A beat driven after s more falling edges is taken at count gap_clock + s + 1
      if (target - longint'(gap_clock) - 1 < 0) begin
        fail($sformatf("frame %0d set up %0d cycles too late to start at the gap", f,
                       longint'(gap_clock) + 1 - target));
        target = longint'(gap_clock) + 1;
      end
      for (int p = 0; p < NUM_PORTS; p++) port_skew[p] = int'(target - longint'(gap_clock) - 1);
      port_skew[NUM_PORTS-1] += lag[f];
      $fwrite(regs_fd, "# tables %0d %0d\n", segment, requests);
      $fwrite(events_fd, "skew %0d limit %0d\n", lag[f],
              gap_skew_limit(range_log2[f], periods[f]));
      if (f + 1 < frames) begin
        fork
          send_frame(f);
          prepare_gap_frame(f + 1, range_log2[f+1], bank_of[f+1], rewrite[f+1], wait_for[f+1]);
        join
      end else begin
        send_frame(f);
      end
      request.push_back(gap_start[0][f*GAP_KEY]);
      $display("tb_top: frame %0d (N %0d, T %0d) requested at cycle %0d, streamed to cycle %0d", f,
               sizes[f], periods[f], gap_start[0][f*GAP_KEY], gap_last[NUM_PORTS-1][f]);
      $fflush();
    end
    for (int p = 0; p < NUM_PORTS; p++) port_skew[p] = 0;
    gap_tail_idle = 1'b1;
    finish(frames, 1, 0, 4_000_000);
    gap_monitor = 1'b0;
    check_gap_errors();
    check_gap_timing(frames, sizes, periods, range_log2, lag);
    for (int f = 2; f < frames; f++) begin
      longint unsigned header = done_cycle.exists(f - 2) ? done_cycle[f-2] : 0;
      $display("figure slot: frame %0d requested at %0d, %0d cycles after the header B of frame %0d %s",
               f, request[f], longint'(request[f]) - longint'(header), f - 2,
               $sformatf("in its slot (at %0d)", header));
    end
    for (int f = 0; f < frames; f++) begin
      if (done_cycle.exists(f) && last_beat_cycle.exists(f)) begin
        $display("figure frame %0d N %0d: header B %0d cycles after its last beat", f, sizes[f],
                 done_cycle[f] - last_beat_cycle[f]);
      end
    end
  endtask

  task automatic check_gap_errors();
    logic [31:0] value;
    check_abort_bits(32'h0);
    reg_read(REG_ERR_STATUS, value);
    if (value[ERR_NO_FREE_SLOT] || value[ERR_INVALID_CONFIG]) begin
      fail($sformatf("ERR_STATUS %h, a frame was refused", value));
    end
    reg_read(REG_DROPPED_BEATS, value);
    if (value != 0) fail($sformatf("DROPPED_BEATS %0d", value));
  endtask

  // Chirp periods, lags and gaps as the ports took them
  task automatic check_gap_timing(int frames, int unsigned sizes[$], int unsigned periods[$],
                                  int unsigned range_log2[$], int unsigned lag[$]);
    for (int f = 0; f < frames; f++) begin
      int unsigned n_log2 = range_log2[f];
      longint lag_low = -1;
      longint lag_high = -1;
      longint period_low = -1;
      longint period_high = -1;
      bit complete = 1'b1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!gap_chirps[p].exists(f) || gap_chirps[p][f] != GAP_CHIRPS) complete = 1'b0;
      end
      if (!complete) begin
        fail($sformatf("frame %0d: not %0d chirp starts on every port", f, GAP_CHIRPS));
        continue;
      end
      for (int c = 0; c < int'(GAP_CHIRPS); c++) begin
        longint unsigned first = gap_start[0][f*GAP_KEY+c];
        longint unsigned latest = gap_start[0][f*GAP_KEY+c];
        longint spread;
        for (int p = 0; p < NUM_PORTS; p++) begin
          longint unsigned start = gap_start[p][f*GAP_KEY+c];
          if (start < first) first = start;
          if (start > latest) latest = start;
          if (p < NUM_PORTS - 1 && start != gap_start[0][f*GAP_KEY+c]) begin
            fail($sformatf("frame %0d chirp %0d: port %0d starts apart from port 0", f, c, p));
          end
          if (c > 0) begin
            longint period = longint'(start) - longint'(gap_start[p][f*GAP_KEY+c-1]);
            if (period_low < 0 || period < period_low) period_low = period;
            if (period > period_high) period_high = period;
          end
        end
        spread = longint'(gap_start[NUM_PORTS-1][f*GAP_KEY+c]) - longint'(first);
        if (lag_low < 0 || spread < lag_low) lag_low = spread;
        if (spread > lag_high) lag_high = spread;
      end
      $display("figure frame %0d N %0d: T %0d (measured %0d to %0d), A %0d, F %0d, %s", f, sizes[f],
               periods[f], period_low, period_high, beat_interval << n_log2, gap_read_time(n_log2),
               (NUM_PORTS > 1) ? $sformatf("lag of port %0d %0d to %0d, skew limit %0d", NUM_PORTS - 1,
                                           lag_low, lag_high, gap_skew_limit(n_log2, periods[f])) :
               $sformatf("one port, no lag (2T - A - F - 16 is %0d)", gap_skew_limit(n_log2, periods[f])));
      if (period_low != longint'(periods[f]) || period_high != longint'(periods[f])) begin
        fail($sformatf("frame %0d: chirp period %0d to %0d, intended %0d", f, period_low,
                       period_high, periods[f]));
      end
      if (periods[f] < gap_read_time(n_log2)) fail($sformatf("frame %0d: T below F", f));
      if (lag_low != longint'(lag[f]) || lag_high != longint'(lag[f])) begin
        fail($sformatf("frame %0d: lag %0d to %0d, intended %0d", f, lag_low, lag_high, lag[f]));
      end
      if (NUM_PORTS > 1 && lag[f] != gap_skew_limit(n_log2, periods[f]) - gap_lag_margin) begin
        fail($sformatf("frame %0d: lag %0d is not %0d inside the skew limit", f, lag[f],
                       gap_lag_margin));
      end

      if (f > 0) begin
        longint unsigned closed = 0;
        longint unsigned opened = 0;
        int closed_port = 0;
        int opened_port = 0;
        longint gap;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (gap_last[p][f-1] > closed) begin
            closed = gap_last[p][f-1];
            closed_port = p;
          end
          if (opened == 0 || gap_start[p][f*GAP_KEY] < opened) begin
            opened = gap_start[p][f*GAP_KEY];
            opened_port = p;
          end
        end
        gap = longint'(opened) - longint'(closed);
        $display("figure gap N %0d to %0d: last beat of frame %0d at %0d (port %0d), %s", sizes[f-1],
                 sizes[f], f - 1, closed, closed_port, $sformatf(
                 "first frame-start beat of frame %0d at %0d (port %0d), gap %0d, G %0d", f, opened,
                 opened_port, gap, gap_after_frame(range_log2[f-1])));
        if (gap != longint'(gap_after_frame(range_log2[f-1]))) begin
          fail($sformatf("frame %0d: gap %0d, intended G = %0d", f, gap,
                         gap_after_frame(range_log2[f-1])));
        end
      end
    end
  endtask
