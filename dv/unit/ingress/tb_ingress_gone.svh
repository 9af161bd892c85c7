  // LATE FLAG RECORDS
  // Stray beats and excess chirp starts of completed ports are noted by the
  // model with the cycle in which they reach the framers (stage C). Grants and
  // error events are logged here and matched against them at the end.
  localparam int unsigned STAGE_C = 3;  // cycles from a beat at the port to its framer
  localparam int unsigned LATE_WINDOW = 6;  // cycles searched for the event of a flag
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;

  typedef struct {
    int port;
    int flag;  // bit of err_flags_t
    int frame;  // model frame index
    longint raised;
  } late_raise_t;

  typedef struct {
    longint at;
    int slot;
    err_flags_t flags;
    bit status_only;
  } late_event_t;

  typedef struct {
    longint at;
    int slot;
    int num;
  } grant_t;

  late_raise_t late_raises[$];
  late_event_t late_events[$];
  grant_t      grants[$];
  longint      request_inputs[$];
  longint      request_cycles[$];
  bit          late_strict = 1'b0;  // every flag leaves within two cycles of the fastest one
  bit          late_counting = 1'b0;  // the counters follow the model
  int          model_dropped = 0;
  int          model_excess = 0;
  longint      base_dropped = 0;
  longint      base_excess = 0;

  function automatic void note_late(int p, int flag);
    if (mframes[mports[p].frame].num < 0) return;
    late_raises.push_back('{port: p, flag: flag, frame: mports[p].frame, raised: -1});
  endfunction

  function automatic void note_request();
    request_inputs.push_back(-1);
  endfunction

  // Called right after the edge that takes the items of a cycle
  function automatic void stamp_inputs(longint at);
    for (int i = late_raises.size() - 1; i >= 0 && late_raises[i].raised < 0; i--) begin
      late_raises[i].raised = at + STAGE_C;
    end
    for (int i = request_inputs.size() - 1; i >= 0 && request_inputs[i] < 0; i--) begin
      request_inputs[i] = at;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (frame_start) begin
        request_cycles.push_back(longint'(cycle));
        if (frame_grant) begin
          grants.push_back('{at: longint'(cycle), slot: int'(frame_slot), num: int'(frame_num)});
        end
      end
      if (err_valid) begin
        late_events.push_back('{at: longint'(cycle), slot: int'(err_slot), flags: err_flags,
                                status_only: err_status_only});
      end
    end
  end

  // Slot of a frame and the first later grant of that slot
  function automatic longint slot_lost_at(int f, output int slot);
    int own;
    own  = -1;
    slot = -1;
    foreach (grants[i]) begin
      if (own < 0 && grants[i].num == mframes[f].num) begin
        own  = i;
        slot = grants[i].slot;
      end else if (own >= 0 && grants[i].slot == slot) begin
        return grants[i].at;
      end
    end
    return NEVER;
  endfunction

  // A flag raised before the grant may leave unmarked for the old slot up to
  // the grant cycle. From the grant on it leaves status-only, and so does a
  // flag still held after the grant cycle.
  function automatic bit event_fits(late_raise_t r, late_event_t e);
    int slot;
    longint lost;
    if (e.at < r.raised || e.at > r.raised + LATE_WINDOW || !e.flags[r.flag]) return 1'b0;
    lost = slot_lost_at(r.frame, slot);
    if (e.status_only) return r.raised >= lost || e.at > lost;
    return e.slot == slot && r.raised < lost && e.at <= lost;
  endfunction

  function automatic string flag_name(int flag);
    return flag == 1 ? "stray beat" : "excess chirp start";
  endfunction

  task automatic show_events_near(longint at);
    foreach (late_events[j]) begin
      if (late_events[j].at + 8 >= at && late_events[j].at <= at + 8) begin
        $display("  event at %0d: slot %0d flags %h status-only %0b", late_events[j].at,
                 late_events[j].slot, late_events[j].flags, late_events[j].status_only);
      end
    end
  endtask

  task automatic check_late_events();
    int latency_min = LATE_WINDOW + 1;
    int latency_max = -1;
    int latency[$];
    int marked = 0;

    // Every flag leaves in an event that fits it
    foreach (late_raises[i]) begin
      late_raise_t r;
      int slot;
      longint lost;
      int first = -1;
      r = late_raises[i];
      lost = slot_lost_at(r.frame, slot);
      foreach (late_events[j]) begin
        if (first < 0 && event_fits(r, late_events[j])) first = j;
      end
      if (first < 0) begin
        fail($sformatf("port %0d %s of frame %0d at stage C in cycle %0d (slot %0d, granted again in %0d): no fitting event",
                       r.port, flag_name(r.flag), mframes[r.frame].num, r.raised, slot,
                       lost == NEVER ? -1 : lost));
        show_events_near(r.raised);
        latency.push_back(-1);
      end else begin
        latency.push_back(int'(late_events[first].at - r.raised));
        marked += int'(late_events[first].status_only);
      end
    end
    foreach (latency[i]) begin
      if (latency[i] >= 0 && latency[i] < latency_min) latency_min = latency[i];
      if (latency[i] > latency_max) latency_max = latency[i];
    end

    // Waiting entries leave within two cycles
    if (late_strict) begin
      foreach (latency[i]) begin
        if (latency[i] > latency_min + 2) begin
          fail($sformatf("port %0d %s at stage C in cycle %0d left %0d cycles later, the fastest flag %0d",
                         late_raises[i].port, flag_name(late_raises[i].flag), late_raises[i].raised,
                         latency[i], latency_min));
          show_events_near(late_raises[i].raised);
        end
      end
    end

    // Every flag of an event comes from a fitting raise
    foreach (late_events[j]) begin
      late_event_t e;
      e = late_events[j];
      if ((e.flags & ~err_flags_t'(11'h102)) != '0) begin
        fail($sformatf("event at %0d carries flags %h beyond chirp_long and excess_chirps", e.at,
                       e.flags));
      end
      for (int b = 0; b < $bits(err_flags_t); b++) begin
        bit explained;
        if (!e.flags[b] || (b != 1 && b != 8)) continue;
        explained = 1'b0;
        foreach (late_raises[i]) begin
          if (late_raises[i].flag == b && event_fits(late_raises[i], e)) explained = 1'b1;
        end
        if (!explained) begin
          fail($sformatf("event at %0d (slot %0d, status-only %0b) carries %s with no fitting flag",
                         e.at, e.slot, e.status_only, b == 1 ? "chirp_long" : "excess_chirps"));
          show_events_near(e.at);
        end
      end
    end

    // Requests two cycles after their frame-start beat
    if (request_inputs.size() != request_cycles.size()) begin
      fail($sformatf("%0d requests for %0d modelled frame starts", request_cycles.size(),
                     request_inputs.size()));
    end
    foreach (request_inputs[i]) begin
      if (i < request_cycles.size() && request_cycles[i] != request_inputs[i] + 2) begin
        fail($sformatf("request in cycle %0d for a frame-start beat in cycle %0d",
                       request_cycles[i], request_inputs[i]));
      end
    end
    $display("late flag events: %0d flags, %0d events, %0d status-only, latency %0d to %0d cycles",
             late_raises.size(), late_events.size(), marked, latency_min, latency_max);
  endtask

  // COUNTERS
  // Checked before every reset and at the end against the model's counts since
  // the last reset
  task automatic check_late_counts();
    if (!late_counting) return;
    if (longint'(dropped_beats) - base_dropped != longint'(model_dropped)) begin
      fail($sformatf("dropped_beats_o rose by %0d, expected %0d",
                     longint'(dropped_beats) - base_dropped, model_dropped));
    end
    if (longint'(excess_chirps) - base_excess != longint'(model_excess)) begin
      fail($sformatf("excess_chirps_o rose by %0d, expected %0d",
                     longint'(excess_chirps) - base_excess, model_excess));
    end
    model_dropped = 0;
    model_excess  = 0;
  endtask

  function automatic void restart_late_counts();
    base_dropped = longint'(dropped_beats);
    base_excess  = longint'(excess_chirps);
  endfunction

  // Counter samples at item positions, compared in pairs
  typedef struct {
    int from;
    int to;
    int dropped;  // expected rise
    int excess;
    string what;
  } count_step_t;

  int          probe_at[int];  // item position to probe index
  longint      probe_dropped[int];
  longint      probe_excess[int];
  count_step_t count_steps[$];

  function automatic void sample_probe(int position);
    if (!probe_at.exists(position)) return;
    probe_dropped[probe_at[position]] = longint'(dropped_beats);
    probe_excess[probe_at[position]]  = longint'(excess_chirps);
  endfunction

  task automatic put_count_step(int from_position, int to_position, int dropped, int excess,
                                string what);
    int index;
    index = count_steps.size();
    probe_at[from_position] = 2 * index;
    probe_at[to_position] = 2 * index + 1;
    count_steps.push_back('{from: 2 * index, to: 2 * index + 1, dropped: dropped, excess: excess,
                            what: what});
  endtask

  // Aborts whose stream flags must hold no late flag of another frame
  int watched_aborts[$];  // request index

  task automatic check_gone_steps();
    foreach (count_steps[i]) begin
      count_step_t s;
      s = count_steps[i];
      if (!probe_dropped.exists(s.from) || !probe_dropped.exists(s.to)) begin
        fail($sformatf("%s: counters not sampled", s.what));
        continue;
      end
      if (probe_dropped[s.to] - probe_dropped[s.from] != longint'(s.dropped) ||
          probe_excess[s.to] - probe_excess[s.from] != longint'(s.excess)) begin
        fail($sformatf("%s: dropped_beats_o rose by %0d and excess_chirps_o by %0d, expected %0d and %0d",
                       s.what, probe_dropped[s.to] - probe_dropped[s.from],
                       probe_excess[s.to] - probe_excess[s.from], s.dropped, s.excess));
      end
    end
    foreach (watched_aborts[i]) begin
      int num;
      int found = -1;
      num = mframes[watched_aborts[i]].num;
      foreach (got_aborts[j]) if (got_aborts[j] == num) found = j;
      if (found < 0) begin
        fail($sformatf("frame %0d was not aborted", num));
      end else if (got_abort_flags[found].chirp_long || got_abort_flags[found].excess_chirps) begin
        fail($sformatf("abort of frame %0d carries flags %h", num, got_abort_flags[found]));
      end
    end
  endtask

  // STIMULUS
  function automatic item_t late_item(int p, bit excess);
    return beat_item(p, data_frame, 0, 0, 1'b0, excess, 0, 1'b0);
  endfunction

  task automatic put_at(int p, int position, item_t it);
    put_idle_to(p, position);
    port_items[p].push_back(it);
  endtask

  // A DDM chirp of the current data frame from a given position
  task automatic put_chirp_at(int p, int position, int chirp, bit fs, int tx = -1, int beats = -1,
                              bit tlast = 1'b1, int pad = -1);
    chirp_shape_t s;
    s = normal_shape(n_default);
    s.tx = tx;
    if (beats >= 0) s.beats = beats;
    s.tlast = tlast;
    put_idle_to(p, position);
    put_chirp(p, data_frame, chirp, fs, s, pad < 0 ? period : pad, 1'b1);
  endtask

  function automatic int items_end();
    int longest = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_items[p].size() > longest) longest = port_items[p].size();
    end
    return longest;
  endfunction

  // A frame of two chirps on every port, which then ends
  task automatic put_whole_frame();
    requests.push_back(ddm_req(7, 1));
    put_frame(ddm_plan(1, n_default), period);
    put_gap(period);
  endtask

  // Two chirps from the given position on one port
  task automatic put_two_chirps(int p, int position, int tx_first = -1);
    put_chirp_at(p, position, 0, 1'b1, tx_first);
    put_chirp_at(p, position + period, 1, 1'b0);
  endtask

  task automatic need_four_ports();
    if (NUM_PORTS != 4) $fatal(1, "TEST FAILED the scenario needs four ports");
    n_default = 128;
    period = n_default * NUM_RX + 64;
    late_counting = 1'b1;
  endtask

  // SCENARIOS
  // Port 3 has completed F in slot 0 when ports 0 to 2 start H in slot 0. H is
  // aborted by an early frame start or by an overflow of its third chirp, which
  // port 3 never closes. Port 3 sends late flags of F before the abort and
  // after it, and joins J, the frame after H, with its next frame start. With
  // an excess chirp before the abort, later beats belong to that chirp and are
  // not counted, so the step after the abort is then an excess chirp only.
  task automatic run_gone_abort();
    need_four_ports();
    for (int overflow = 0; overflow < 2; overflow++) begin
      for (int excess_first = 0; excess_first < 2; excess_first++) begin
        int start;
        int abort_at;
        int join_at;
        put_whole_frame();
        start = items_end() + 10;
        watched_aborts.push_back(requests.size());
        requests.push_back(req(1, 7, 2, 0, overflow, 0, 1));
        for (int p = 0; p < 3; p++) begin
          for (int c = 0; c < (overflow ? 3 : 1); c++) put_chirp_at(p, start + c * period, c, c == 0);
        end
        abort_at = start + (overflow ? 2 : 1) * period;
        join_at  = overflow ? abort_at + period : abort_at;
        put_at(3, start + 300, late_item(3, 1'b0));
        if (excess_first) put_at(3, start + 320, late_item(3, 1'b1));
        put_count_step(abort_at + 100, abort_at + 400, !excess_first, 1,
                       $sformatf("port 3 after the %s abort of request %0d",
                                 string'(overflow ? "overflow" : "early-start"), requests.size() - 1));
        if (!excess_first) put_at(3, abort_at + 200, late_item(3, 1'b0));
        put_at(3, abort_at + 220, late_item(3, 1'b1));
        data_frame++;
        requests.push_back(ddm_req(7, 1));
        for (int p = 0; p < 3; p++) put_two_chirps(p, join_at);
        put_two_chirps(3, join_at + 600);
        data_frame++;
        align_ports();
        put_gap(period);
      end
    end
    drive_all();
  endtask

  // One late flag of port 3 around the grant of its slot to H, which ports 0
  // to 2 start. The flag reaches the framers from three cycles before the
  // grant to four after it. Then ports 2 and 3 both hold F while ports 0 and 1
  // start H, so two flags meet around the grant. Each H then ends and is the
  // completed frame of the next case.
  task automatic run_gone_raise();
    need_four_ports();
    put_whole_frame();
    for (int excess = 0; excess < 2; excess++) begin
      for (int d = -6; d <= 3; d++) begin
        int start;
        start = items_end() + 10;
        requests.push_back(ddm_req(7, 1));
        for (int p = 0; p < 3; p++) put_two_chirps(p, start);
        put_at(3, start + d, late_item(3, excess));
        put_two_chirps(3, start + 60);
        data_frame++;
        align_ports();
        put_gap(period);
      end
    end
    for (int d2 = -3; d2 <= 0; d2++) begin
      for (int d3 = -3; d3 <= 0; d3++) begin
        int start;
        start = items_end() + 10;
        requests.push_back(ddm_req(7, 1));
        for (int p = 0; p < 2; p++) put_two_chirps(p, start);
        put_at(2, start + d2, late_item(2, 1'b0));
        put_at(3, start + d3, late_item(3, 1'b0));
        put_two_chirps(2, start + 60);
        put_two_chirps(3, start + 70);
        data_frame++;
        align_ports();
        put_gap(period);
      end
    end
    drive_all();
  endtask

  // Three entries at once around a grant. Ports 1 to 3 trail in F (slot 0),
  // and port 0 starts Q, one chirp, while F still holds slot 0, so Q takes
  // slot 1. Once F has ended, port 0 streams stray beats of Q and starts H,
  // which takes slot 0. Port 3 raises a flag of F just before the grant, which
  // waits in the slot 0 entry, and port 2 one from the grant on, which is
  // status-only. Q never completes, so each case ends with a reset.
  task automatic run_gone_entries();
    need_four_ports();
    for (int v = 0; v < 16; v++) begin
      int start;
      int start_h;
      int d2;
      int d3;
      int stream;
      d2 = (v & 1) ? 0 : -1;
      d3 = -1 - ((v >> 1) & 3);
      stream = 2 + ((v >> 3) & 1);
      put_reset(4);
      start = items_end() + 10;
      requests.push_back(ddm_req(7, 1));
      put_chirp_at(0, start, 0, 1'b1);
      put_chirp_at(0, start + period, 1, 1'b0, -1, -1, 1'b1, n_default);
      for (int p = 1; p < 4; p++) put_two_chirps(p, start + 300);
      data_frame++;
      requests.push_back(ddm_req(7, 0));
      put_chirp_at(0, start + period + n_default + 20, 0, 1'b1);
      data_frame++;
      start_h = start + 3 * period + 300;
      for (int k = stream; k > 0; k--) put_at(0, start_h - k, late_item(0, 1'b0));
      requests.push_back(ddm_req(7, 0));
      put_chirp_at(0, start_h, 0, 1'b1);
      put_at(2, start_h + d2, late_item(2, 1'b0));
      put_at(3, start_h + d3, late_item(3, 1'b0));
      data_frame++;
      align_ports();
      put_gap(200);
    end
    put_reset(4);
    drive_all();
  endtask

  // Flags raised with a frame-start beat belong to the chirp's own frame and
  // travel with its descriptor. Port 3 starts its part of a frame at stage C in
  // the cycle of a grant or in a cycle around it, with a wrong transmit slot on
  // its first chirp, or closing its last chirp of the frame before short.
  task automatic run_gone_start_flags();
    need_four_ports();
    put_whole_frame();

    // Slot error, port 3 starts H with ports 0 to 2 or one cycle apart, while H
    // takes the slot of F
    for (int o = -1; o <= 2; o++) begin
      int start;
      start = items_end() + 10;
      requests.push_back(ddm_req(7, 1));
      for (int p = 0; p < 3; p++) put_two_chirps(p, start);
      put_two_chirps(3, start + o, 5);
      data_frame++;
      align_ports();
      put_gap(period);
    end

    // Slot error, port 3 joins X at stage C in the cycle in which H takes
    // slot 1, the slot of port 3's completed frame F, or one or two cycles
    // before. F takes slot 1 because E still holds slot 0 at its start.
    for (int o = -3; o <= -1; o++) begin
      int start;
      int start_x;
      int start_h;
      start = items_end() + 10;
      requests.push_back(ddm_req(7, 1));
      for (int p = 0; p < 4; p++) begin
        put_chirp_at(p, start + (p == 3 ? 300 : 0), 0, 1'b1);
        put_chirp_at(p, start + (p == 3 ? 300 : 0) + period, 1, 1'b0, -1, -1, 1'b1, n_default);
      end
      data_frame++;
      requests.push_back(ddm_req(7, 1));
      for (int p = 0; p < 3; p++) put_two_chirps(p, start + period + n_default + 20);
      put_two_chirps(3, start + 300 + period + n_default + 20);
      data_frame++;
      start_x = start + 4 * period;
      requests.push_back(ddm_req(7, 0));
      for (int p = 0; p < 3; p++) put_chirp_at(p, start_x, 0, 1'b1, -1, -1, 1'b1, n_default);
      start_h = start_x + 300;
      put_at(3, start_h + o - 1, late_item(3, 1'b0));
      put_chirp_at(3, start_h + o, 0, 1'b1, 5, -1, 1'b1, n_default);
      data_frame++;
      requests.push_back(ddm_req(7, 1));
      for (int p = 0; p < 3; p++) put_two_chirps(p, start_h);
      put_two_chirps(3, start_h + 400);
      data_frame++;
      align_ports();
      put_gap(period);
    end

    // Short last chirp of F, closed by port 3's frame start of H, which takes
    // slot 1 because F still holds slot 0
    for (int o = -1; o <= 2; o++) begin
      int start;
      int start_h;
      start = items_end() + 10;
      requests.push_back(ddm_req(7, 1));
      start_h = start + period + n_default + 30;
      for (int p = 0; p < 3; p++) begin
        put_chirp_at(p, start, 0, 1'b1);
        put_chirp_at(p, start + period, 1, 1'b0, -1, -1, 1'b1, n_default);
      end
      put_chirp_at(3, start, 0, 1'b1);
      put_chirp_at(3, start + period, 1, 1'b0, -1, n_default - 10, 1'b0, n_default - 10);
      data_frame++;
      requests.push_back(ddm_req(7, 1));
      for (int p = 0; p < 3; p++) put_two_chirps(p, start_h);
      put_two_chirps(3, start_h + o);
      data_frame++;
      align_ports();
      put_gap(period);
    end

    // Short last chirp of F, closed by port 3's frame start at stage C in the
    // grant cycle of H: ports 0 and 3 ask for X, which is refused, and port 0
    // asks again one cycle later for H
    begin
      int start;
      int start_x;
      start = items_end() + 10;
      requests.push_back(ddm_req(7, 1));
      start_x = start + period + n_default + 30;
      for (int p = 0; p < 3; p++) begin
        put_chirp_at(p, start, 0, 1'b1);
        put_chirp_at(p, start + period, 1, 1'b0, -1, -1, 1'b1, n_default);
      end
      put_chirp_at(3, start, 0, 1'b1);
      put_chirp_at(3, start + period, 1, 1'b0, -1, n_default - 10, 1'b0, n_default - 10);
      data_frame++;
      requests.push_back(req(0, 7, 1));
      put_at(0, start_x, beat_item(0, data_frame, 0, 0, 1'b1, 1'b1, 0, 1'b0));
      put_at(3, start_x, beat_item(3, data_frame, 0, 0, 1'b1, 1'b1, 0, 1'b0));
      data_frame++;
      requests.push_back(ddm_req(7, 1));
      put_two_chirps(0, start_x + 1);
      for (int p = 1; p < 4; p++) put_two_chirps(p, start_x + 200 + 20 * p);
      data_frame++;
      align_ports();
      put_gap(period);
    end
    drive_all();
  endtask

  // A second request one cycle behind a grant: ports 0 and 1 start X in slot
  // 0, the slot of F, and port 0 starts H one cycle later, which aborts X and
  // takes slot 1. Port 3 has completed F and sends a late flag around the two
  // grants, and another after the abort. Ports 1 to 3 join H later.
  task automatic run_gone_second_request();
    need_four_ports();
    for (int excess = 0; excess < 2; excess++) begin
      for (int d = -4; d <= 3; d++) begin
        int start;
        put_whole_frame();
        start = items_end() + 10;
        watched_aborts.push_back(requests.size());
        requests.push_back(ddm_req(7, 1));
        put_at(0, start, beat_item(0, data_frame, 0, 0, 1'b1, 1'b1, 0, 1'b0));
        put_chirp_at(1, start, 0, 1'b1, -1, -1, 1'b1, n_default);
        put_at(3, start + d, late_item(3, excess));
        put_count_step(start + 50, start + 150, !excess, 1,
                       $sformatf("port 3 after the abort of request %0d", requests.size() - 1));
        if (!excess) put_at(3, start + 100, late_item(3, 1'b0));
        put_at(3, start + 110, late_item(3, 1'b1));
        data_frame++;
        requests.push_back(ddm_req(7, 1));
        put_two_chirps(0, start + 1);
        put_two_chirps(1, start + 300);
        put_two_chirps(2, start + 300);
        put_two_chirps(3, start + 320);
        data_frame++;
        align_ports();
        put_gap(period);
      end
    end
    drive_all();
  endtask

  // Two grants of slot 0 while port 3 still holds F: H is aborted, by an
  // overflow of its third chirp or by a frame start of ports 0 to 2 whose
  // request is refused, and J then takes slot 0. Port 3 sends late flags after
  // each step and one around the grant of J.
  task automatic run_gone_two_grants();
    need_four_ports();
    for (int overflow = 0; overflow < 2; overflow++) begin
      for (int d = -3; d <= 1; d++) begin
        int start;
        int abort_at;
        int start_j;
        put_whole_frame();
        start = items_end() + 10;
        watched_aborts.push_back(requests.size());
        requests.push_back(req(1, 7, 2, 0, overflow, 0, 1));
        for (int p = 0; p < 3; p++) begin
          for (int c = 0; c < (overflow ? 3 : 1); c++) put_chirp_at(p, start + c * period, c, c == 0);
        end
        abort_at = start + (overflow ? 2 : 1) * period;
        data_frame++;
        if (!overflow) begin
          requests.push_back(req(0, 7, 1));
          for (int p = 0; p < 3; p++) put_at(p, abort_at, beat_item(p, data_frame, 0, 0, 1'b1, 1'b1, 0, 1'b0));
          data_frame++;
        end
        start_j = abort_at + period;
        put_at(3, start + 200, late_item(3, 1'b0));
        put_at(3, abort_at + 100, late_item(3, 1'b0));
        put_at(3, start_j + d, late_item(3, 1'b0));
        put_at(3, start_j + 100, late_item(3, 1'b0));
        put_at(3, start_j + 150, late_item(3, 1'b1));
        requests.push_back(ddm_req(7, 1));
        for (int p = 0; p < 3; p++) put_two_chirps(p, start_j);
        put_two_chirps(3, start_j + 400);
        data_frame++;
        align_ports();
        put_gap(period);
      end
    end
    drive_all();
  endtask

  // Port 0 holds R in slot 0, port 1 holds T in slot 1 and port 3 holds E,
  // whose slot went to R. One of them sends a stray beat every cycle while the
  // other two send one each. T and R never complete, so each case ends with a
  // reset.
  task automatic run_late_stream();
    need_four_ports();
    late_strict = 1'b1;
    for (int v = 0; v < 6; v++) begin
      int start;
      int start_r;
      int start_stream;
      int streamer;
      int single_at;
      streamer = (v % 3 == 0) ? 1 : (v % 3 == 1) ? 0 : 3;
      single_at = 8 + v / 3;
      put_reset(4);
      start = items_end() + 10;
      requests.push_back(ddm_req(7, 1));
      for (int p = 0; p < 2; p++) begin
        put_chirp_at(p, start, 0, 1'b1);
        put_chirp_at(p, start + period, 1, 1'b0, -1, -1, 1'b1, n_default);
      end
      for (int p = 2; p < 4; p++) put_two_chirps(p, start + 300);
      data_frame++;
      requests.push_back(ddm_req(7, 0));
      for (int p = 0; p < 2; p++) put_chirp_at(p, start + period + n_default + 20, 0, 1'b1);
      data_frame++;
      start_r = start + 3 * period + 300;
      requests.push_back(ddm_req(7, 0));
      put_chirp_at(0, start_r, 0, 1'b1, -1, -1, 1'b1, n_default);
      data_frame++;
      start_stream = start_r + 300;
      for (int k = 0; k < 3; k++) begin
        int p;
        p = (k == 2) ? 3 : k;
        if (p == streamer) begin
          for (int i = 0; i < 24; i++) put_at(p, start_stream + i, late_item(p, 1'b0));
        end else begin
          put_at(p, start_stream + single_at, late_item(p, 1'b0));
        end
      end
      align_ports();
      put_gap(200);
    end
    put_reset(4);
    drive_all();
  endtask
