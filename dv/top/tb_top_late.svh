  // LATE FLAGS OF A FINISHED FRAME
  // Frame 0 runs on every port through to its header, and the block goes idle with both slots
  // FREE. The other ports then start frame 1 in one cycle, and it is granted slot 0 again. The
  // last port, done with frame 0 and not yet at its frame start, sends a stray beat and an excess
  // chirp start with one more beat (+late_flags stray, excess or both), and joins frame 1 40 to 80
  // cycles after the others, the lag drawn from +late_seed. The flags belong to frame 0, whose
  // header is long written, so they set ERR_STATUS and reach no header. With abort_next, ERR_STATUS
  // is cleared of them and frame 1 is cut off by the next frame start, and its abort must not set
  // them again. The DDM profile and chirp period are those of the aborts with chirps in flight.
  localparam int unsigned LATE_STRAY_OFFSET = 12;  // from the frame start of the other ports
  localparam int unsigned LATE_EXCESS_OFFSET = 20;  // excess chirp start, its second beat one later
  localparam int unsigned LATE_LAG_LOW = 40;
  localparam int unsigned LATE_LAG_HIGH = 80;
  localparam int unsigned LATE_FLAG_WAIT = 2000;  // last late beat to ERR_STATUS showing the flags
  localparam int unsigned LATE_ABORT_CHIRPS = 3;  // chirps of frame 1 before it is cut off
  localparam int unsigned LATE_ABORT_SETTLE = 40;  // frame start that aborts to the ERR_STATUS read
  localparam logic [AXIS_DATA_W-1:0] LATE_BEAT_DATA = {4{16'h0040, 16'hffc0}};

  // The monitor keeps its own count, so every offset comes from one count. Beats of a port before
  // its first frame-start beat after arming are the late beats.
  bit                     late_monitor = 1'b0;
  longint unsigned        late_clock = 0;
  longint unsigned        late_frame_start[NUM_PORTS];
  longint unsigned        late_beat_cycle [$];
  int unsigned            late_beat_port  [$];
  logic [AXIS_USER_W-1:0] late_beat_user  [$];

  always @(posedge clk) begin
    late_clock++;
    if (late_monitor && rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (tvalid[p] && tready[p] && late_frame_start[p] == 0) begin
          if (tuser[p][TUSER_FRAME_BIT]) begin
            late_frame_start[p] = late_clock;
          end else begin
            late_beat_cycle.push_back(late_clock);
            late_beat_port.push_back(p);
            late_beat_user.push_back(tuser[p]);
          end
        end
      end
    end
  end

  // One beat on the last port, taken offset cycles after the frame start. A beat driven after the
  // k-th falling edge past that rising edge is taken k cycles after it.
  task automatic late_beat(int unsigned offset, inout int unsigned edges, input bit chirp_start);
    logic [AXIS_USER_W-1:0] user = '0;
    user[TUSER_CHIRP_BIT] = chirp_start;
    while (edges < offset) begin
      @(negedge clk);
      edges++;
    end
    g_xcvr[NUM_PORTS-1].u_xcvr.send_beat(user, 1'b0, LATE_BEAT_DATA);
    edges++;
  endtask

  // The late beats come shift cycles later than their offsets
  task automatic late_flags_sent(bit stray, bit excess, int unsigned shift = 0);
    int unsigned edges = 0;
    wait_frame_start();
    if (stray) late_beat(LATE_STRAY_OFFSET + shift, edges, 1'b0);
    if (excess) begin
      late_beat(LATE_EXCESS_OFFSET + shift, edges, 1'b1);
      late_beat(LATE_EXCESS_OFFSET + shift + 1, edges, 1'b0);
    end
  endtask

  // ERR_STATUS read until every late flag shows, or LATE_FLAG_WAIT cycles have passed
  task automatic late_flags_seen(logic [31:0] expected, output logic [31:0] status,
                                 output longint unsigned waited);
    longint unsigned from = late_clock;
    do begin
      repeat (8) @(posedge clk);
      reg_read(REG_ERR_STATUS, status);
    end while ((status & expected) != expected && late_clock < from + longint'(LATE_FLAG_WAIT));
    waited = late_clock - from;
  endtask

  // N = 128, L = 32, M = 4, transmitters 0 to 2 on bands 0 to 2. Frame 0 runs through to its
  // header, and the block is then idle with both slots FREE.
  task automatic late_first_frame();
    int unsigned bands[NUM_TX];
    logic [31:0] status;
    logic [31:0] dropped_beats;
    logic [31:0] excess_chirps;
    foreach (bands[k]) bands[k] = (k < 3) ? k : 0;
    stage_ddm(7, 5, 2, NUM_TX'(3'b111), band_list(bands));
    program_profile();
    set_timing(beat_interval, (NUM_RX << 7) / 2 + 64);

    send_frame(0);
    wait_frames(1, 1_500_000);
    wait_idle(1_000_000);
    reg_read(REG_STATUS, status);
    if (status[6:0] != 7'h01) begin
      fail($sformatf("STATUS %h before frame 1, expected idle with both slots FREE", status));
    end
    reg_read(REG_DROPPED_BEATS, dropped_beats);
    reg_read(REG_EXCESS_CHIRPS, excess_chirps);
    if (dropped_beats != 0 || excess_chirps != 0) begin
      fail($sformatf("DROPPED_BEATS %0d and EXCESS_CHIRPS %0d after the clean frame 0",
                     dropped_beats, excess_chirps));
    end
  endtask

  task automatic run_late_flags(bit abort_next);
    string which = "both";
    string kinds;
    int unsigned seed = 1;
    int unsigned lag;
    bit stray;
    bit excess;
    sgr_random draw;
    logic [31:0] late_bits;
    logic [31:0] status;
    logic [31:0] flags;
    logic [31:0] after_clear = '0;
    logic [31:0] after_abort = '0;
    logic [31:0] value;
    logic [31:0] dropped_beats;
    logic [31:0] excess_chirps;
    logic [31:0] frame_number;
    longint unsigned waited;
    longint unsigned abort_start = 0;
    int reused_frame = abort_next ? 2 : 1;  // the frame whose header follows frame 0's

    void'($value$plusargs("late_flags=%s", which));
    void'($value$plusargs("late_seed=%d", seed));
    stray  = (which == "stray" || which == "both");
    excess = (which == "excess" || which == "both");
    if (!stray && !excess) begin
      $fatal(1, "TEST FAILED +late_flags=%s, expected stray, excess or both", which);
    end
    draw = new(64'(seed));
    lag = LATE_LAG_LOW + draw.below(LATE_LAG_HIGH - LATE_LAG_LOW + 1);
    if (!excess) kinds = "stray beat";
    else if (!stray) kinds = "excess chirp";
    else kinds = "stray beat and excess chirp";
    late_bits = (stray ? 32'h1 << ERR_CHIRP_LONG : 32'h0) |
        (excess ? 32'h1 << ERR_EXCESS_CHIRPS : 32'h0);

    late_first_frame();

    // Frame 1 with the late flags of frame 0 on the last port
    if (abort_next) expect_abort(1);
    foreach (late_frame_start[p]) late_frame_start[p] = 0;
    late_monitor = 1'b1;
    port_skew[NUM_PORTS-1] = lag;
    fork
      send_frame(1, abort_next ? LATE_ABORT_CHIRPS : -1);
      begin
        late_flags_sent(stray, excess);
        late_flags_seen(late_bits, flags, waited);
        reg_read(REG_STATUS, status);
        reg_read(REG_FRAME_NUM, frame_number);
        reg_read(REG_DROPPED_BEATS, dropped_beats);
        reg_read(REG_EXCESS_CHIRPS, excess_chirps);
        if (abort_next) begin
          reg_write(REG_ERR_STATUS, late_bits);
          reg_read(REG_ERR_STATUS, after_clear);
        end
      end
    join
    port_skew[NUM_PORTS-1] = 0;
    late_monitor = 1'b0;

    // Frame 2 cuts frame 1 off at its next chirp slot on every port
    if (abort_next) begin
      fork
        send_frame(2);
        begin
          wait_frame_start();
          abort_start = late_clock;
          repeat (LATE_ABORT_SETTLE) @(posedge clk);
          reg_read(REG_ERR_STATUS, after_abort);
        end
      join
    end
    finish(2, 1, 32'(abort_next));

    check_late_stimulus(stray, excess, lag);
    $display("figure late flags: %s on port %0d, ERR_STATUS %h read %0d cycles after the last %s",
             kinds, NUM_PORTS - 1, flags, waited, "late beat");
    if ((flags & ABORT_AND_STREAM_BITS) != late_bits) begin
      fail($sformatf("ERR_STATUS %h after the late beats of frame 0, expected %h in the bits %h",
                     flags, late_bits, ABORT_AND_STREAM_BITS));
    end
    if (status[2:1] != 2'd1 || status[4:3] != 2'd0 || frame_number != 1) begin
      fail($sformatf("STATUS %h and FRAME_NUM %0d after the late beats, %s", status,
                     frame_number, "expected frame 1 in slot 0 and slot 1 FREE"));
    end
    if (dropped_beats != 32'(stray) || excess_chirps != 32'(excess)) begin
      fail($sformatf("DROPPED_BEATS %0d and EXCESS_CHIRPS %0d after the late beats, %s %0d and %0d",
                     dropped_beats, excess_chirps, "expected", stray, excess));
    end
    reg_read(REG_DROPPED_BEATS, value);
    if (value != 32'(stray)) begin
      fail($sformatf("DROPPED_BEATS %0d at the end, expected %0d", value, stray));
    end
    reg_read(REG_EXCESS_CHIRPS, value);
    if (value != 32'(excess)) begin
      fail($sformatf("EXCESS_CHIRPS %0d at the end, expected %0d", value, excess));
    end

    // Neither header carries the late flags
    check_late_header(0, 0, late_bits);
    check_late_header(1, reused_frame, late_bits);

    if (abort_next) begin
      $display("figure ERR_STATUS %h after the clear, %h %0d cycles after the frame start %s",
               after_clear, after_abort, LATE_ABORT_SETTLE, "that aborts frame 1");
      if ((after_clear & late_bits) != 0) begin
        fail($sformatf("ERR_STATUS %h after the write-one-to-clear of %h", after_clear, late_bits));
      end
      if (abort_start == 0) fail("frame 2's frame start not seen");
      if (!after_abort[ERR_ABORT_EARLY_START] || (after_abort & late_bits) != 0) begin
        fail($sformatf("ERR_STATUS %h after the abort of frame 1, expected abort_early_start %s",
                       after_abort, $sformatf("without %h, the late flags of frame 0", late_bits)));
      end
      check_abort_bits(32'h1 << ERR_ABORT_EARLY_START);
    end else begin
      check_abort_bits(late_bits);
    end
  endtask

  // Frame starts and late beats as the ports show them
  task automatic check_late_stimulus(bit stray, bit excess, int unsigned lag,
                                     int unsigned shift = 0, int frame = 1);
    longint unsigned start = late_frame_start[0];
    int unsigned expected = 32'(stray) + 2 * 32'(excess);
    for (int p = 1; p < NUM_PORTS - 1; p++) begin
      if (late_frame_start[p] != start) begin
        fail($sformatf("frame %0d starts on port %0d in cycle %0d, on port 0 in cycle %0d", frame,
                       p, late_frame_start[p], start));
      end
    end
    $display("figure frame %0d starts in cycle %0d, on port %0d %0d cycles later", frame, start,
             NUM_PORTS - 1, longint'(late_frame_start[NUM_PORTS-1]) - longint'(start));
    if (start == 0 || late_frame_start[NUM_PORTS-1] != start + longint'(lag)) begin
      fail($sformatf("frame %0d starts on port %0d in cycle %0d, expected %0d", frame,
                     NUM_PORTS - 1, late_frame_start[NUM_PORTS-1], start + longint'(lag)));
    end
    if (late_beat_cycle.size() != expected) begin
      fail($sformatf("%0d beats before a frame start, expected %0d", late_beat_cycle.size(),
                     expected));
      return;
    end
    for (int k = 0; k < late_beat_cycle.size(); k++) begin
      int unsigned offset = (stray && k == 0) ? LATE_STRAY_OFFSET + shift :
          LATE_EXCESS_OFFSET + shift + ((k == expected - 1) ? 1 : 0);
      logic [AXIS_USER_W-1:0] user = '0;
      user[TUSER_CHIRP_BIT] = (offset == LATE_EXCESS_OFFSET + shift);
      $display("figure late beat on port %0d, TUSER %h, %0d cycles after the frame start",
               late_beat_port[k], late_beat_user[k],
               longint'(late_beat_cycle[k]) - longint'(start));
      if (late_beat_port[k] != NUM_PORTS - 1 || late_beat_user[k] != user ||
          late_beat_cycle[k] != start + longint'(offset)) begin
        fail($sformatf("late beat %0d on port %0d with TUSER %h in cycle %0d, %s %0d, %h, %0d", k,
                       late_beat_port[k], late_beat_user[k], late_beat_cycle[k], "expected port",
                       NUM_PORTS - 1, user, start + longint'(offset)));
      end
    end
  endtask

  task automatic check_late_header(int unsigned index, int frame, logic [31:0] late_bits);
    logic [31:0] number = ring_header_word(index, 0);
    logic [31:0] errors = ring_header_word(index, 4);
    $display("figure frame %0d header word 4 %h", frame, errors);
    if (number != 32'(frame)) begin
      fail($sformatf("header %0d in the ring is of frame %0d, expected %0d", index, number, frame));
    end else if ((errors & late_bits) != 0) begin
      fail($sformatf("frame %0d header word 4 %h carries %h, late flags of frame 0", frame, errors,
                     errors & late_bits));
    end
  endtask

  // LATE FLAGS AFTER AN ABORT
  // After frame 0, the other ports start frame 1 in slot 0 without the last port and give it one
  // chirp. Their frame start of frame 2 one chirp period later aborts frame 1 early, while the last
  // port is still with frame 0. The stream bits of ERR_STATUS are cleared once the abort shows, and
  // the last port then sends a stray beat and an excess chirp start with one more beat before it
  // joins frame 2. Those beats belong to frame 0, so they must still count and set ERR_STATUS, and
  // reach no header.
  localparam int unsigned AFTER_ABORT_SHIFT = 150;  // late beats later than in late_flags
  localparam int unsigned AFTER_ABORT_LAG = 320;  // last port's frame start of frame 2
  localparam logic [31:0] STREAM_BITS = 32'h1 << ERR_CHIRP_SHORT | 32'h1 << ERR_CHIRP_LONG |
      32'h1 << ERR_SLOT_ERROR | 32'h1 << ERR_EXCESS_CHIRPS;

  // Frame-start beats of each port, and its beats before the first and between the first two
  bit              absent_monitor = 1'b0;
  longint unsigned absent_clock = 0;
  longint unsigned absent_start  [NUM_PORTS] [$];
  int unsigned     absent_early  [NUM_PORTS];
  int unsigned     absent_beats  [NUM_PORTS];
  int unsigned     absent_chirps [NUM_PORTS];
  int unsigned     absent_closes [NUM_PORTS];

  always @(posedge clk) begin
    absent_clock++;
    if (absent_monitor && rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (tvalid[p] && tready[p]) begin
          if (tuser[p][TUSER_FRAME_BIT]) absent_start[p].push_back(absent_clock);
          if (absent_start[p].size() == 0) begin
            absent_early[p]++;
          end else if (absent_start[p].size() == 1) begin
            absent_beats[p]++;
            if (tuser[p][TUSER_CHIRP_BIT]) absent_chirps[p]++;
            if (tlast[p]) absent_closes[p]++;
          end
        end
      end
    end
  end

  task automatic run_late_flags_after_abort();
    logic [31:0] late_bits = 32'h1 << ERR_CHIRP_LONG | 32'h1 << ERR_EXCESS_CHIRPS;
    logic [31:0] abort_bit = 32'h1 << ERR_ABORT_EARLY_START;
    logic [31:0] abort_report = '0;
    logic [31:0] after_clear = '0;
    logic [31:0] flags;
    logic [31:0] status;
    logic [31:0] frame_number;
    logic [31:0] dropped_beats;
    logic [31:0] excess_chirps;
    logic [31:0] value;
    longint unsigned waited;
    longint unsigned cleared_at = 0;

    late_first_frame();

    // Frame 1 on every port but the last, one chirp long
    expect_abort(1);
    foreach (absent_start[p]) begin
      absent_start[p].delete();
      absent_early[p]  = 0;
      absent_beats[p]  = 0;
      absent_chirps[p] = 0;
      absent_closes[p] = 0;
    end
    absent_monitor = 1'b1;
    port_absent[NUM_PORTS-1] = 1'b1;
    send_frame(1, 1);
    port_absent[NUM_PORTS-1] = 1'b0;

    // Frame 2 aborts frame 1, and the last port sends the late beats of frame 0 before it joins
    foreach (late_frame_start[p]) late_frame_start[p] = 0;
    late_monitor = 1'b1;
    port_skew[NUM_PORTS-1] = AFTER_ABORT_LAG;
    fork
      send_frame(2);
      begin
        wait_frame_start();
        repeat (LATE_ABORT_SETTLE) @(posedge clk);
        reg_read(REG_ERR_STATUS, abort_report);
        reg_write(REG_ERR_STATUS, STREAM_BITS);
        reg_read(REG_ERR_STATUS, after_clear);
        cleared_at = late_clock;
      end
      begin
        late_flags_sent(1'b1, 1'b1, AFTER_ABORT_SHIFT);
        late_flags_seen(late_bits, flags, waited);
        reg_read(REG_STATUS, status);
        reg_read(REG_FRAME_NUM, frame_number);
        reg_read(REG_DROPPED_BEATS, dropped_beats);
        reg_read(REG_EXCESS_CHIRPS, excess_chirps);
      end
    join
    port_skew[NUM_PORTS-1] = 0;
    late_monitor = 1'b0;
    absent_monitor = 1'b0;
    finish(2, 1, 1);

    check_absent_stimulus();
    check_late_stimulus(1'b1, 1'b1, AFTER_ABORT_LAG, AFTER_ABORT_SHIFT, 2);

    // The abort alone, then no stream bit before the late beats
    $display("figure ERR_STATUS %h %0d cycles after the frame start that aborts frame 1, %s",
             abort_report, LATE_ABORT_SETTLE, $sformatf("%h after the clear in cycle %0d",
                                                        after_clear, cleared_at));
    if ((abort_report & ABORT_AND_STREAM_BITS) != abort_bit) begin
      fail($sformatf("ERR_STATUS %h after the abort of frame 1, expected %h in the bits %h",
                     abort_report, abort_bit, ABORT_AND_STREAM_BITS));
    end
    if ((after_clear & ABORT_AND_STREAM_BITS) != abort_bit) begin
      fail($sformatf("ERR_STATUS %h after the write-one-to-clear of %h, expected %h in the bits %h",
                     after_clear, STREAM_BITS, abort_bit, ABORT_AND_STREAM_BITS));
    end
    if (late_beat_cycle.size() == 0 || cleared_at == 0 || cleared_at >= late_beat_cycle[0]) begin
      fail($sformatf("ERR_STATUS cleared in cycle %0d, not before the first late beat", cleared_at));
    end

    // The late beats are counted and flagged for frame 0
    $display("figure late flags after the abort: ERR_STATUS %h read %0d cycles after the last %s",
             flags, waited, $sformatf("late beat, DROPPED_BEATS %0d, EXCESS_CHIRPS %0d",
                                      dropped_beats, excess_chirps));
    if ((flags & ABORT_AND_STREAM_BITS) != (late_bits | abort_bit)) begin
      fail($sformatf("ERR_STATUS %h after the late beats of frame 0, expected %h in the bits %h",
                     flags, late_bits | abort_bit, ABORT_AND_STREAM_BITS));
    end
    if (status[4:3] != 2'd1 || frame_number != 2) begin
      fail($sformatf("STATUS %h and FRAME_NUM %0d after the late beats, %s", status,
                     frame_number, "expected frame 2 in slot 1"));
    end
    if (dropped_beats != 1 || excess_chirps != 1) begin
      fail($sformatf("DROPPED_BEATS %0d and EXCESS_CHIRPS %0d after the late beats, expected 1 and 1",
                     dropped_beats, excess_chirps));
    end
    reg_read(REG_DROPPED_BEATS, value);
    if (value != 1) fail($sformatf("DROPPED_BEATS %0d at the end, expected 1", value));
    reg_read(REG_EXCESS_CHIRPS, value);
    if (value != 1) fail($sformatf("EXCESS_CHIRPS %0d at the end, expected 1", value));

    // Neither header carries the late flags
    check_late_header(0, 0, late_bits);
    check_late_header(1, 2, late_bits);
    check_abort_bits(late_bits | abort_bit);
  endtask

  // Frame 1 on the other ports alone, one whole chirp each, and the last port silent before its
  // late beats
  task automatic check_absent_stimulus();
    int unsigned n = 1 << committed[0][3:0];
    int unsigned last = NUM_PORTS - 1;
    if (absent_start[0].size() < 2 || absent_start[last].size() < 1) begin
      fail($sformatf("%0d frame starts on port 0 and %0d on port %0d, expected 2 and 1",
                     absent_start[0].size(), absent_start[last].size(), last));
      return;
    end
    $display("figure frame 1 starts in cycle %0d, frame 2 %0d cycles later on port 0, %s",
             absent_start[0][0], absent_start[0][1] - absent_start[0][0],
             $sformatf("%0d cycles later on port %0d", absent_start[last][0] - absent_start[0][1],
                       last));
    for (int p = 0; p < last; p++) begin
      if (absent_start[p].size() < 2 || absent_start[p][0] != absent_start[0][0] ||
          absent_start[p][1] != absent_start[0][1]) begin
        fail($sformatf("port %0d does not start frames 1 and 2 with port 0", p));
      end else if (absent_early[p] != 0 || absent_beats[p] != n || absent_chirps[p] != 1 ||
                   absent_closes[p] != 1) begin
        fail($sformatf("port %0d: %0d beats before frame 1, %0d beats, %0d chirp starts and %s",
                       p, absent_early[p], absent_beats[p], absent_chirps[p],
                       $sformatf("%0d TLAST in frame 1, expected 0, %0d, 1 and 1", absent_closes[p],
                                 n)));
      end
    end
    if (absent_start[last][0] != absent_start[0][1] + longint'(AFTER_ABORT_LAG) ||
        absent_early[last] != 3) begin
      fail($sformatf("port %0d: first frame start in cycle %0d after %0d beats, expected %0d and 3",
                     last, absent_start[last][0], absent_early[last],
                     absent_start[0][1] + longint'(AFTER_ABORT_LAG)));
    end
  endtask
