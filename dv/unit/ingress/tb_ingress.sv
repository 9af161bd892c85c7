module tb_ingress;
  import sgr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned MAX_FRAMES = 64;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "TEST FAILED watchdog at cycle %0d", cycle);
    end
  end

  // DUT
  logic       [NUM_PORTS-1:0]                  tvalid;
  logic       [NUM_PORTS-1:0]                  tready;
  logic       [NUM_PORTS-1:0][AXIS_DATA_W-1:0] tdata;
  logic       [NUM_PORTS-1:0][AXIS_USER_W-1:0] tuser;
  logic       [NUM_PORTS-1:0]                  tlast;
  logic                                        frame_start_next;
  logic                                        frame_start;
  logic                                        frame_grant;
  logic                                        frame_slot;
  logic       [  FRAME_W-1:0]                  frame_num;
  profile_t                                    frame_prof;
  logic                                        frame_abort;
  logic                                        frame_abort_slot;
  logic       [  FRAME_W-1:0]                  frame_abort_num;
  abort_reason_t                               frame_abort_reason;
  err_flags_t                                  frame_abort_flags;
  logic                                        frame_end;
  logic                                        frame_end_slot;
  logic       [         31:0]                  frame_end_sat;
  logic                                        beat_valid;
  logic                                        beat_ready;
  pair_beat_t                                  beat;
  logic       [   NUM_RX-1:0][           15:0] sat_count;
  logic       [         31:0]                  dropped_beats;
  logic       [         31:0]                  excess_chirps;
  logic                                        busy;
  logic                                        err_valid;
  logic                                        err_slot;
  err_flags_t                                  err_flags;
  logic                                        err_status_only;
  ecc_inject_t                                 ecc_inject;
  ecc_event_t                                  ecc_event;

  sgr_ingress u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .s_axis_tvalid_i   (tvalid),
    .s_axis_tready_o   (tready),
    .s_axis_tdata_i    (tdata),
    .s_axis_tuser_i    (tuser),
    .s_axis_tlast_i    (tlast),
    .frame_start_next_o(frame_start_next),
    .frame_start_o     (frame_start),
    .frame_grant_i     (frame_grant),
    .frame_slot_i      (frame_slot),
    .frame_num_i       (frame_num),
    .frame_prof_i      (frame_prof),
    .frame_abort_o     (frame_abort),
    .frame_abort_slot_o(frame_abort_slot),
    .frame_abort_num_o (frame_abort_num),
    .frame_abort_reason_o(frame_abort_reason),
    .frame_abort_flags_o(frame_abort_flags),
    .frame_end_o       (frame_end),
    .frame_end_slot_o  (frame_end_slot),
    .frame_end_sat_o   (frame_end_sat),
    .beat_valid_o      (beat_valid),
    .beat_ready_i      (beat_ready),
    .beat_o            (beat),
    .sat_count_o       (sat_count),
    .dropped_beats_o   (dropped_beats),
    .excess_chirps_o   (excess_chirps),
    .err_valid_o       (err_valid),
    .err_slot_o        (err_slot),
    .err_flags_o       (err_flags),
    .err_status_only_o (err_status_only),
    .busy_o            (busy),
    .ecc_inject_i      (ecc_inject),
    .ecc_event_o       (ecc_event)
  );

  int errors = 0;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $fatal(1, "TEST FAILED too many errors");
    end
  endtask

  // REQUEST SCRIPT
  // Each frame request takes the next entry: grant or refuse, and the
  // profile it gets. Loops below the legal minimum keep frames short, which
  // ingress accepts because the profile check belongs to the sequencer.
  typedef struct {
    bit grant;
    int n_log2;
    int l_log2;
    int timeout;
    bit overflow;  // the scenario expects a chirp buffer overflow in this frame
    bit both;  // and a frame start in the cycle of the overflow
    bit ddm;  // Doppler-division MIMO: L chirps, every one in slot 0
  } request_t;

  request_t requests[$];

  // SEQUENCER STUB
  int stub_requests = 0;
  int stub_grants = 0;
  bit [1:0] slot_busy = '0;
  int slot_frame[2];

  always_comb begin
    request_t r;
    r = (stub_requests < requests.size()) ? requests[stub_requests] : '{0, 7, 1, 0, 0, 0, 0};
    frame_grant = r.grant && (slot_busy != 2'b11);
    frame_slot = slot_busy[0];
    frame_num = FRAME_W'(stub_grants);
    frame_prof = '0;
    frame_prof.n_log2 = NLOG2_W'(r.n_log2);
    frame_prof.l_log2 = NLOG2_W'(r.l_log2);
    frame_prof.chirp_timeout = 16'(r.timeout);
    frame_prof.mimo = r.ddm ? MIMO_DDM : MIMO_TDM;
    frame_prof.rwin_bank = 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (frame_start) begin
        if (stub_requests >= requests.size()) begin
          fail("frame request beyond the script");
        end else if (requests[stub_requests].grant && slot_busy == 2'b11) begin
          fail("no free slot for a scripted grant");
        end
        // Counts move with nonblocking writes, so the answer stays stable
        // while the block samples it on this edge
        if (frame_grant) begin
          slot_busy[frame_slot] <= 1'b1;
          slot_frame[frame_slot] = stub_grants;
          stub_grants <= stub_grants + 1;
        end
        stub_requests <= stub_requests + 1;
      end
      if (frame_end) begin
        slot_busy[frame_end_slot] <= 1'b0;
      end
      if (frame_abort) begin
        slot_busy[frame_abort_slot] <= 1'b0;
      end
    end
  end

  // EARLY REQUEST
  // frame_start_next announces every request one cycle ahead. It stays low
  // for a frame-start beat with which a port joins a frame already asked for.
  logic start_next_q = 1'b0;
  int   requests_foretold = 0;
  int   joins_unannounced = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (frame_start !== start_next_q) begin
        fail($sformatf("frame_start %b after frame_start_next %b", frame_start, start_next_q));
      end
      if (frame_start_next) begin
        requests_foretold++;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (u_dut.a_valid_q[p] && u_dut.a_user_q[p][TUSER_FRAME_BIT] && !u_dut.a_request[p]) begin
          joins_unannounced++;
        end
      end
    end
    start_next_q <= frame_start_next;
  end

  // SAMPLE DATA
  // A fixed function of frame, chirp, channel and index, with an offset per
  // channel for the DC sums and the odd full-scale value. This function and the
  // item builders stay out of line, because Verilator otherwise inlines them at
  // every chirp of every scenario and the model took half an hour to compile.
  function automatic logic [31:0] sample_of(int frame, int chirp, int x, int n);
    /*verilator no_inline_task*/
    int unsigned h;
    logic signed [15:0] i;
    logic signed [15:0] q;
    h = (frame * 7919 + chirp * 104729 + x * 1299709 + n * 15485863) ^ 32'h5bd1e995;
    h = h ^ (h >> 13);
    h = h * 32'h5bd1e995;
    h = h ^ (h >> 15);
    i = 16'(int'(h[11:0]) - 2048 + x * 300);
    q = 16'(int'(h[23:12]) - 2048 - x * 200);
    if (h[31:26] == 6'd0) begin
      i = 16'sh7fff;
    end
    if (h[31:26] == 6'd1) begin
      q = 16'sh8000;
    end
    return {q, i};
  endfunction

  // STIMULUS QUEUES
  typedef struct packed {
    logic valid;
    logic [AXIS_DATA_W-1:0] data;
    logic [AXIS_USER_W-1:0] user;
    logic last;
  } item_t;

  item_t port_items[NUM_PORTS][$];
  int    data_frame = 0;  // frame id used in the sample function

  function automatic item_t idle_item();
    /*verilator no_inline_task*/
    item_t it;
    it = '0;
    return it;
  endfunction

  function automatic item_t beat_item(int p, int frame, int chirp, int n, bit fs, bit cs, int tx,
                                      bit last);
    /*verilator no_inline_task*/
    item_t it;
    it.valid = 1'b1;
    for (int c = 0; c < 4; c++) begin
      it.data[32*c+:32] = sample_of(frame, chirp, 4 * p + c, n);
    end
    it.user = '0;
    it.user[TUSER_FRAME_BIT] = fs;
    it.user[TUSER_CHIRP_BIT] = cs || fs;
    it.user[TUSER_TX_LSB+:TX_W] = TX_W'(tx);
    it.last = last;
    return it;
  endfunction

  // Chirp variants on one port
  typedef struct {
    int beats;  // beats sent
    bit tlast;  // TLAST on the last beat sent
    int tx;  // -1 for the expected slot
    int gap_at;  // beat index before which a gap is inserted, -1 none
    int gap;
  } chirp_shape_t;

  function automatic chirp_shape_t normal_shape(int n);
    /*verilator no_inline_task*/
    chirp_shape_t s;
    s.beats = n;
    s.tlast = 1'b1;
    s.tx = -1;
    s.gap_at = -1;
    s.gap = 0;
    return s;
  endfunction

  // One chirp on one port, padded with idle cycles to the chirp period
  task automatic put_chirp(int p, int frame, int chirp, bit fs, chirp_shape_t s, int period,
                           bit ddm = 1'b0);
    int used = 0;
    int tx;
    tx = (s.tx >= 0) ? s.tx : ddm ? 0 : chirp % NUM_TX;
    for (int n = 0; n < s.beats; n++) begin
      if (n == s.gap_at) begin
        repeat (s.gap) port_items[p].push_back(idle_item());
        used += s.gap;
      end
      port_items[p].push_back(
          beat_item(p, frame, chirp, n, fs && n == 0, n == 0, tx, s.tlast && n == s.beats - 1));
      used++;
    end
    while (used < period) begin
      port_items[p].push_back(idle_item());
      used++;
    end
  endtask

  task automatic put_idle(int p, int cycles);
    repeat (cycles) port_items[p].push_back(idle_item());
  endtask

  // Pads every port to the same length
  task automatic align_ports();
    int longest = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_items[p].size() > longest) longest = port_items[p].size();
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      put_idle(p, longest - port_items[p].size());
    end
  endtask

  // REFERENCE MODEL
  // The framing rules of the specification, applied to the same beats the
  // driver sends, one cycle at a time across all ports.
  typedef struct {
    int num;  // frame number, -1 when refused
    int n_log2;
    int l_log2;
    int timeout;
    bit aborted;
    bit ended;
    bit long_flag;
    int ports_done;
    int sat_ch[NUM_RX];
    bit overflow;  // aborted by the scripted overflow
    bit both;  // aborted by a frame start in the cycle of an overflow
    err_flags_t stream_flags;  // flags raised before the abort cycle
    bit ddm;
  } mframe_t;

  class mchirp_t;
    int frame;  // model frame index
    int chirp;
    int count[NUM_PORTS];
    bit closed[NUM_PORTS];
    bit short_flag;
    bit slot_error;
    bit sat;
    int half;  // chirp buffer half, modelled only in the ECC scenario
    logic [AXIS_DATA_W-1:0] data[NUM_PORTS][RANGE_MAX];
    int ecc_kind[int];  // by port * RANGE_MAX + index: 1 single, 2 double error
    logic [AXIS_DATA_W-1:0] ecc_flip[int];  // data bits flipped in the stored word
  endclass

  typedef struct {
    int state;   // 0 wait, 1 active, 2 done
    int frame;
    bit open;
    int count;
    int chirp;
    int idle;
    bit excess;
    bit behind;
  } mport_t;

  mframe_t mframes               [        $];
  mchirp_t mchirps               [int];
  mport_t  mports                [NUM_PORTS];
  int      latest = -1;
  int      model_requests = 0;
  int      stub_model_grants = 0;
  int      expected_chirps       [        $];  // keys of complete chirps in output order
  int      expected_ends         [        $];  // model frame indices in end order
  int      expected_aborts       [        $];

  // Stream flags of one cycle. The block kills every port of a frame in its
  // abort cycle, so flags of that cycle never reach the frame.
  err_flags_t cycle_flags[int];
  bit         aborted_now[int];

  function automatic void raise(int f, int flag);
    err_flags_t flags;
    if (f < 0) return;
    flags = cycle_flags.exists(f) ? cycle_flags[f] : '0;
    flags[flag] = 1'b1;
    cycle_flags[f] = flags;
  endfunction

  function automatic int chirp_key(int f, int c);
    return f * 8192 + c;
  endfunction

  function automatic int total_chirps(int f);
    return mframes[f].ddm ? 1 << mframes[f].l_log2 : NUM_TX << mframes[f].l_log2;
  endfunction

  // Transmit slot of a chirp, and its loop
  function automatic int slot_of_chirp(int f, int c);
    return mframes[f].ddm ? 0 : c % NUM_TX;
  endfunction

  function automatic int loop_of_chirp(int f, int c);
    return mframes[f].ddm ? c : c / NUM_TX;
  endfunction

  // ECC INJECTION MODEL
  // An armed single shot flips the lowest-numbered bank written in the first
  // cycle with a write, a continuous injection every write while armed. The
  // scenario arms only inside gaps of every port, so the order of writes in
  // the model is the order in the chirp buffer.
  localparam int unsigned CODE_W = 137;  // 128 data and 9 check bits

  typedef struct {
    int key;
    int port;
    int index;
  } mwrite_t;

  mwrite_t     cycle_writes[$];
  ecc_inject_t model_inject = '0;
  bit          model_shot_spent = 1'b0;
  int          next_half = 0;
  int          shots_armed = 0;

  function automatic logic [AXIS_DATA_W-1:0] data_flip(ecc_inject_t cfg);
    logic [AXIS_DATA_W-1:0] m;
    m = '0;
    if (int'(cfg.bit_a) < AXIS_DATA_W) m[cfg.bit_a] = 1'b1;
    if (cfg.two_bits && int'(cfg.bit_b) < AXIS_DATA_W) m[cfg.bit_b] = 1'b1;
    return m;
  endfunction

  task automatic model_flip(mwrite_t w, ecc_inject_t cfg);
    int slot_key;
    slot_key = w.port * RANGE_MAX + w.index;
    mchirps[w.key].ecc_kind[slot_key] = cfg.two_bits ? 2 : 1;
    mchirps[w.key].ecc_flip[slot_key] = data_flip(cfg);
  endtask

  task automatic model_inject_cycle();
    if (model_inject.armed && model_inject.continuous) begin
      foreach (cycle_writes[i]) model_flip(cycle_writes[i], model_inject);
    end else if (model_inject.armed && !model_shot_spent && cycle_writes.size() != 0) begin
      int best = 0;
      for (int i = 1; i < cycle_writes.size(); i++) begin
        int bank_i;
        int bank_best;
        bank_i = mchirps[cycle_writes[i].key].half * NUM_PORTS + cycle_writes[i].port;
        bank_best = mchirps[cycle_writes[best].key].half * NUM_PORTS + cycle_writes[best].port;
        if (bank_i < bank_best) best = i;
      end
      model_flip(cycle_writes[best], model_inject);
      model_shot_spent = 1'b1;
    end
    cycle_writes.delete();
  endtask

  task automatic model_close(int p, bit short_flag);
    int key;
    key = chirp_key(mports[p].frame, mports[p].chirp);
    mchirps[key].closed[p] = 1'b1;
    mchirps[key].count[p] = mports[p].count;
    if (short_flag) begin
      mchirps[key].short_flag = 1'b1;
      raise(mports[p].frame, 0);
    end
    mports[p].open = 1'b0;
    mports[p].chirp++;
    begin
      bit all_closed = 1'b1;
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (!mchirps[key].closed[q]) all_closed = 1'b0;
      end
      if (all_closed && !mframes[mports[p].frame].aborted) expected_chirps.push_back(key);
    end
    if (mports[p].chirp == total_chirps(mports[p].frame)) begin
      mports[p].state  = 2;
      mports[p].excess = 1'b0;
      mframes[mports[p].frame].ports_done++;
      if (mframes[mports[p].frame].ports_done == NUM_PORTS && !mframes[mports[p].frame].aborted) begin
        mframes[mports[p].frame].ended = 1'b1;
        expected_ends.push_back(mports[p].frame);
      end
    end
  endtask

  task automatic model_abort(int f);
    if (!mframes[f].aborted && !mframes[f].ended) begin
      mframes[f].aborted = 1'b1;
      aborted_now[f] = 1'b1;
      if (mframes[f].num >= 0) expected_aborts.push_back(f);
    end
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (mports[q].frame == f && mports[q].state != 0) begin
        mports[q].state = 0;
        mports[q].open  = 1'b0;
      end
    end
  endtask

  task automatic model_write(int p, item_t it);
    int key;
    key = chirp_key(mports[p].frame, mports[p].chirp);
    cycle_writes.push_back('{key: key, port: p, index: mports[p].count});
    mchirps[key].data[p][mports[p].count] = it.data;
    for (int c = 0; c < 4; c++) begin
      logic signed [15:0] i;
      logic signed [15:0] q;
      int n;
      i = it.data[32*c+:16];
      q = it.data[32*c+16+:16];
      n = int'(i == 16'sh7fff || i == 16'sh8000 || q == 16'sh7fff || q == 16'sh8000);
      if (n != 0) begin
        mchirps[key].sat = 1'b1;
        raise(mports[p].frame, 10);
      end
      mframes[mports[p].frame].sat_ch[4*p+c] += n;
    end
    mports[p].count++;
  endtask

  task automatic model_start_chirp(int p, item_t it);
    int key;
    int f;
    f   = mports[p].frame;
    key = chirp_key(f, mports[p].chirp);
    if (!mchirps.exists(key)) begin
      mchirp_t mc;
      mc = new();
      mc.frame = f;
      mc.chirp = mports[p].chirp;
      mc.short_flag = 1'b0;
      mc.slot_error = 1'b0;
      mc.sat = 1'b0;
      mc.half = next_half;
      next_half ^= 1;
      for (int q = 0; q < NUM_PORTS; q++) begin
        mc.count[q]  = 0;
        mc.closed[q] = 1'b0;
      end
      mchirps[key] = mc;
    end
    if (int'(it.user[TUSER_TX_LSB+:TX_W]) != slot_of_chirp(f, mports[p].chirp)) begin
      mchirps[key].slot_error = 1'b1;
      raise(f, 2);
    end
    mports[p].open  = 1'b1;
    mports[p].count = 0;
    model_write(p, it);
    // TLAST on the start beat closes a chirp of one beat
    if (it.last) model_close(p, 1'b1);
  endtask

  task automatic model_cycle(item_t items[NUM_PORTS]);
    int new_frame = -1;
    bit requested[NUM_PORTS];
    int old_latest;
    old_latest = latest;
    for (int p = 0; p < NUM_PORTS; p++) begin
      item_t it;
      bit fs;
      bit cs;
      it = items[p];
      requested[p] = 1'b0;
      fs = it.valid && it.user[TUSER_FRAME_BIT];
      cs = it.valid && (it.user[TUSER_CHIRP_BIT] || fs);

      // timeout
      if (!it.valid && mports[p].state == 1 && mports[p].open) begin
        mports[p].idle++;
        if (mframes[mports[p].frame].timeout != 0 &&
            mports[p].idle == mframes[mports[p].frame].timeout + 1) begin
          model_close(p, 1'b1);
        end
      end
      if (it.valid) mports[p].idle = 0;

      if (cs && mports[p].state == 1 && mports[p].open) begin
        model_close(p, 1'b1);
      end

      if (fs) begin
        if (mports[p].state == 1) model_abort(mports[p].frame);
        if (mports[p].behind) begin
          mports[p].frame = old_latest;
        end else begin
          if (new_frame < 0) begin
            mframe_t  mf;
            request_t r;
            r = requests[model_requests++];
            note_request();
            mf.num = -1;
            if (r.grant) begin
              mf.num = stub_model_grants;
              stub_model_grants++;
            end
            mf.n_log2  = r.n_log2;
            mf.l_log2  = r.l_log2;
            mf.timeout = r.timeout;
            mf.aborted = r.overflow || !r.grant;
            mf.overflow = r.overflow;
            mf.both = r.both;
            mf.ddm = r.ddm;
            mf.stream_flags = '0;
            if (r.overflow) expected_aborts.push_back(mframes.size());
            mf.ended = 1'b0;
            mf.long_flag = 1'b0;
            mf.ports_done = 0;
            for (int x = 0; x < NUM_RX; x++) mf.sat_ch[x] = 0;
            mframes.push_back(mf);
            new_frame = mframes.size() - 1;
          end
          mports[p].frame = new_frame;
          requested[p] = 1'b1;
        end
        mports[p].behind = 1'b0;
        mports[p].state  = mframes[mports[p].frame].aborted ? 0 : 1;
        mports[p].chirp  = 0;
        mports[p].open   = 1'b0;
        mports[p].excess = 1'b0;
        if (mports[p].state == 1) model_start_chirp(p, it);
      end else if (cs) begin
        if (mports[p].state == 1) model_start_chirp(p, it);
        else if (mports[p].state == 2) begin
          mports[p].excess = 1'b1;
          raise(mports[p].frame, 8);
          note_late(p, 8);
          model_excess++;
        end
      end else if (it.valid) begin
        if (mports[p].state == 1 && mports[p].open) begin
          model_write(p, it);
          if (mports[p].count == (1 << mframes[mports[p].frame].n_log2)) begin
            model_close(p, 1'b0);
          end else if (it.last) begin
            model_close(p, 1'b1);
          end
        end else if (mports[p].state == 1 || (mports[p].state == 2 && !mports[p].excess)) begin
          // After the port's last chirp the flag reaches no chirp of the frame
          if (mports[p].state == 1) mframes[mports[p].frame].long_flag = 1'b1;
          raise(mports[p].frame, 1);
          if (mports[p].state == 2) note_late(p, 1);
          model_dropped++;
        end
      end
    end
    foreach (cycle_flags[f]) begin
      if (!aborted_now.exists(f)) mframes[f].stream_flags |= cycle_flags[f];
    end
    cycle_flags.delete();
    aborted_now.delete();
    if (new_frame >= 0) begin
      latest = new_frame;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!requested[p]) mports[p].behind = 1'b1;
      end
    end
    model_inject_cycle();
  endtask

  // RESET IN TRAFFIC
  // The block is reset before the item at a given position, and the model
  // forgets the open frame, which produces no further event.
  int reset_at[int];  // item position to reset length in cycles
  ecc_inject_t inject_at[int];  // item position to injection setting
  int items_driven = 0;

  task automatic put_reset(int cycles);
    align_ports();
    reset_at[port_items[0].size()] = cycles;
  endtask

  task automatic model_reset();
    foreach (mframes[f]) begin
      if (!mframes[f].ended) mframes[f].aborted = 1'b1;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      mports[p].state  = 0;
      mports[p].frame  = -1;
      mports[p].open   = 0;
      mports[p].behind = 0;
      mports[p].excess = 0;
      mports[p].idle   = 0;
    end
    latest = -1;
    expected_chirps.delete();
    check_key = -1;
  endtask

  task automatic apply_reset(int cycles);
    if (verbose) $display("cycle %0d: reset, output valid %0b", cycle, beat_valid);
    check_late_counts();
    tvalid <= '0;
    rst_n  <= 1'b0;
    model_reset();
    slot_busy <= '0;
    repeat (cycles) @(posedge clk);
    restart_late_counts();
    rst_n <= 1'b1;
  endtask

  // DRIVER
  task automatic drive_all();
    while (1) begin
      item_t items[NUM_PORTS];
      bit any = 1'b0;
      if (reset_at.exists(items_driven)) apply_reset(reset_at[items_driven]);
      sample_probe(items_driven);
      if (inject_at.exists(items_driven)) begin
        ecc_inject <= inject_at[items_driven];
        model_inject = inject_at[items_driven];
        model_shot_spent = 1'b0;
        if (inject_at[items_driven].armed && !inject_at[items_driven].continuous) shots_armed++;
      end
      items_driven++;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_items[p].size() != 0) begin
          items[p] = port_items[p].pop_front();
          any = 1'b1;
        end else begin
          items[p] = idle_item();
        end
      end
      if (!any) break;
      for (int p = 0; p < NUM_PORTS; p++) begin
        tvalid[p] <= items[p].valid;
        tdata[p]  <= items[p].data;
        tuser[p]  <= items[p].user;
        tlast[p]  <= items[p].last;
      end
      model_cycle(items);
      @(posedge clk);
      stamp_inputs(longint'(cycle));
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (items[p].valid && !tready[p]) fail("TREADY low out of reset");
      end
    end
    tvalid <= '0;
  endtask

  // CONSUMER
  int ready_percent = 90;

  always @(posedge clk) begin
    beat_ready <= ($urandom_range(99) < ready_percent);
  end

  // CHECKER
  // Slot of a granted frame number
  int number_slot[int];

  always @(posedge clk) begin
    if (rst_n && frame_start && frame_grant) number_slot[int'(frame_num)] = int'(frame_slot);
  end

  function automatic int slot_of_number(int num);
    return number_slot.exists(num) ? number_slot[num] : -1;
  endfunction

  int got_frames_long[int];  // frame number to OR of chirp_long
  bit check_double_seen = 1'b0;  // uncorrectable word met in the chirp being checked
  int want_corrected = 0;
  int want_uncorrectable = 0;
  int want_double_addr[$];
  int double_chirps = 0;
  longint chirp_first_cycle = 0;
  longint chirp_span_max = 0;  // cycles from a chirp's first beat out to its last
  int check_key = -1;
  int check_pair = 0;
  int check_index = 0;
  int chirps_checked = 0;
  bit verbose = 0;
  int beats_skipped = 0;
  bit aborted_num[int];

  function automatic int num_of(int f);
    return mframes[f].num;
  endfunction

  function automatic bit is_aborted_number(int num);
    foreach (mframes[f]) begin
      if (mframes[f].num == num && mframes[f].aborted) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (verbose && (u_dut.port_overflow != 0 || u_dut.start_abort_now != 0)) begin
      $display("cycle %0d: overflow %b start_abort %b busy %b tag_valid %b reading %b", cycle,
               u_dut.port_overflow, u_dut.start_abort_now, u_dut.u_write.bank_busy_q,
               u_dut.u_write.tag_valid_q, u_dut.u_read.reading_q);
      $display(
          "  rd_active %b half %0d pair %0d index %0d out_valid %b out_last %b closed %b counts %p",
          u_dut.u_read.rd_active_q, u_dut.u_read.rd_half_q, u_dut.u_read.rd_pair_q,
          u_dut.u_read.rd_index_q, u_dut.head_valid, u_dut.head_last, u_dut.u_write.bank_closed_q,
          u_dut.u_write.bank_count_q);
    end
  end

  always @(posedge clk) begin
    if (rst_n && beat_valid && beat_ready) begin
      check_beat();
    end
  end

  task automatic check_beat();
    mchirp_t mc;
    int f;
    int n;
    // The rest of a chirp cut off by its frame's abort is never checked
    if (check_key >= 0 && mframes[mchirps[check_key].frame].aborted) check_key = -1;
    if (is_aborted_number(int'(beat.desc.frame))) begin
      beats_skipped++;
      return;
    end
    if (check_key < 0) begin
      while (expected_chirps.size() != 0 && mframes[mchirps[expected_chirps[0]].frame].aborted) begin
        void'(expected_chirps.pop_front());
      end
      if (expected_chirps.size() == 0) begin
        fail($sformatf("unexpected beat of frame %0d chirp %0d", beat.desc.frame, beat.desc.chirp));
        return;
      end
      check_key = expected_chirps.pop_front();
      if (verbose)
        $display(
            "cycle %0d: chirp %0d of frame %0d starts",
            cycle,
            mchirps[check_key].chirp,
            num_of(
                mchirps[check_key].frame
            )
        );
      check_pair  = 0;
      check_index = 0;
      check_double_seen = 1'b0;
      chirp_first_cycle = longint'(cycle);
    end
    mc = mchirps[check_key];
    f  = mc.frame;
    n  = 1 << mframes[f].n_log2;
    got_frames_long[num_of(f)] |= int'(beat.desc.err.chirp_long);

    if (int'(beat.desc.frame) != num_of(f) || int'(beat.desc.chirp) != mc.chirp) begin
      fail($sformatf(
           "beat of frame %0d chirp %0d, expected frame %0d chirp %0d",
           beat.desc.frame,
           beat.desc.chirp,
           num_of(
               f
           ),
           mc.chirp
           ));
    end
    if (beat.desc.slot != 1'(slot_of_number(num_of(f)))) fail("slot of the chirp");
    if (int'(beat.desc.loop) != loop_of_chirp(f, mc.chirp) ||
        int'(beat.desc.tx) != slot_of_chirp(f, mc.chirp)) begin
      fail($sformatf("loop %0d tx %0d of chirp %0d", beat.desc.loop, beat.desc.tx, mc.chirp));
    end
    if (int'(beat.desc.n_log2) != mframes[f].n_log2) fail("n_log2");
    if (beat.desc.last_chirp != (mc.chirp == total_chirps(f) - 1)) fail("last_chirp");
    if (beat.desc.err.chirp_short != mc.short_flag) begin
      fail($sformatf(
           "chirp_short %0b expected %0b on chirp %0d",
           beat.desc.err.chirp_short,
           mc.short_flag,
           mc.chirp
           ));
    end
    if (beat.desc.err.slot_error != mc.slot_error) begin
      fail($sformatf("slot_error on chirp %0d", mc.chirp));
    end
    if (beat.desc.err.adc_saturation != mc.sat)
      fail($sformatf("adc_saturation on chirp %0d", mc.chirp));
    if (int'(beat.pair) != check_pair || int'(beat.index) != check_index) begin
      fail($sformatf(
           "pair %0d index %0d, expected %0d %0d", beat.pair, beat.index, check_pair, check_index));
    end
    if (beat.last != (check_pair == NUM_PAIRS - 1 && check_index == n - 1)) fail("last flag");

    // Each word is read once per channel pair it holds, unless it is zero filled
    begin
      int p;
      int word_key;
      p = check_pair / 2;
      word_key = p * RANGE_MAX + check_index;
      if (!mc.slot_error && check_index < mc.count[p] && mc.ecc_kind.exists(word_key)) begin
        if (mc.ecc_kind[word_key] == 2) begin
          if (!check_double_seen) double_chirps++;
          check_double_seen = 1'b1;
          want_uncorrectable++;
          want_double_addr.push_back((mc.half * NUM_PORTS + p) * RANGE_MAX + check_index);
        end else begin
          want_corrected++;
        end
      end
    end
    if (beat.desc.err.ecc_double != check_double_seen) begin
      fail($sformatf("ecc_double %0b expected %0b on chirp %0d pair %0d index %0d",
                     beat.desc.err.ecc_double, check_double_seen, mc.chirp, check_pair, check_index));
    end

    for (int k = 0; k < 2; k++) begin
      int x;
      int p;
      logic [31:0] want;
      longint sum_i;
      longint sum_q;
      x = 2 * check_pair + k;
      p = x / 4;
      want = '0;
      sum_i = 0;
      sum_q = 0;
      if (!mc.slot_error) begin
        if (check_index < mc.count[p]) want = mc.data[p][check_index][32*(x%4)+:32];
        if (check_index < mc.count[p] && mc.ecc_kind.exists(p * RANGE_MAX + check_index) &&
            mc.ecc_kind[p*RANGE_MAX+check_index] == 2) begin
          want ^= mc.ecc_flip[p*RANGE_MAX+check_index][32*(x%4)+:32];
        end
        for (int j = 0; j < mc.count[p]; j++) begin
          sum_i += longint'($signed(mc.data[p][j][32*(x%4)+:16]));
          sum_q += longint'($signed(mc.data[p][j][32*(x%4)+16+:16]));
        end
      end
      if (beat.sample[k] != want) begin
        fail($sformatf(
             "chirp %0d channel %0d index %0d: %08h expected %08h",
             mc.chirp,
             x,
             check_index,
             beat.sample[k],
             want
             ));
      end
      if (check_index == 0 && (longint'($signed(
              beat.sum_i[k]
          )) != sum_i || longint'($signed(
              beat.sum_q[k]
          )) != sum_q)) begin
        fail($sformatf(
             "chirp %0d channel %0d sums %0d %0d expected %0d %0d",
             mc.chirp,
             x,
             $signed(
                 beat.sum_i[k]
             ),
             $signed(
                 beat.sum_q[k]
             ),
             sum_i,
             sum_q
             ));
      end
    end

    if (check_index == n - 1) begin
      check_index = 0;
      check_pair++;
      if (check_pair == NUM_PAIRS) begin
        check_key = -1;
        chirps_checked++;
        if (longint'(cycle) - chirp_first_cycle + 1 > chirp_span_max) begin
          chirp_span_max = longint'(cycle) - chirp_first_cycle + 1;
        end
      end
    end else begin
      check_index++;
    end
  endtask

  // ECC EVENTS
  // The testbench stands in for control: it disarms a single shot on its
  // injected pulse.
  int got_corrected = 0;
  int got_uncorrectable = 0;
  int got_injected = 0;
  int got_double_addr[$];

  always @(posedge clk) begin
    if (rst_n) begin
      got_corrected += int'(ecc_event.corrected);
      got_uncorrectable += int'(ecc_event.uncorrectable);
      if (ecc_event.uncorrectable > ECC_COUNT_W'(1)) fail("two uncorrectable reads in one cycle");
      if (ecc_event.uncorrectable != 0) got_double_addr.push_back(int'(ecc_event.addr));
      if (ecc_event.injected && !ecc_inject.continuous) begin
        got_injected++;
        ecc_inject.armed <= 1'b0;
      end
    end
  end

  task automatic check_ecc();
    if (got_corrected != want_corrected) begin
      fail($sformatf("%0d corrected reads, expected %0d", got_corrected, want_corrected));
    end
    if (got_uncorrectable != want_uncorrectable) begin
      fail($sformatf("%0d uncorrectable reads, expected %0d", got_uncorrectable,
                     want_uncorrectable));
    end
    if (got_injected != shots_armed) begin
      fail($sformatf("%0d single-shot injections reported, %0d armed", got_injected, shots_armed));
    end
    want_double_addr.sort();
    got_double_addr.sort();
    if (got_double_addr != want_double_addr) begin
      fail($sformatf("uncorrectable addresses %p, expected %p", got_double_addr, want_double_addr));
    end
    $display("ECC: %0d corrected, %0d uncorrectable reads, %0d chirps flagged ecc_double",
             got_corrected, got_uncorrectable, double_chirps);
  endtask

  // FRAME EVENTS
  int got_ends[$];
  int got_end_sat[$];
  logic [NUM_RX-1:0][15:0] got_sat_counts[$];
  int got_aborts[$];
  abort_reason_t got_abort_reasons[$];
  err_flags_t got_abort_flags[$];
  int end_pending = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (verbose && frame_end) $display("cycle %0d: frame end slot %0d", cycle, frame_end_slot);
      if (verbose && frame_abort) $display("cycle %0d: frame abort %0d", cycle, frame_abort_num);
      if (verbose && frame_start)
        $display(
            "cycle %0d: frame request grant %0d slot %0d num %0d",
            cycle,
            frame_grant,
            frame_slot,
            frame_num
        );
      if (frame_end) begin
        got_ends.push_back(slot_frame[frame_end_slot]);
        got_end_sat.push_back(int'(frame_end_sat));
        end_pending = 2;
      end
      if (end_pending != 0) begin
        end_pending--;
        if (end_pending == 0) got_sat_counts.push_back(sat_count);
      end
      if (frame_abort) begin
        got_aborts.push_back(int'(frame_abort_num));
        got_abort_reasons.push_back(frame_abort_reason);
        got_abort_flags.push_back(frame_abort_flags);
        if (slot_frame[frame_abort_slot] != int'(frame_abort_num))
          fail("abort slot and number disagree");
      end
    end
  end

  // LATE FLAGS AT CONTROL
  // The slot flags that control keeps from ingress events, cleared by the
  // grant of the slot. A frame that leaves its slot may carry only late flags
  // that the model gives to it.
  err_flags_t late_slot_flags[2];
  int late_slot_num[2] = '{-1, -1};
  int status_only_long = 0;
  int status_only_excess = 0;
  int slot_events = 0;
  int entries_moved = 0;
  int entry_wait[3] = '{0, 0, 0};
  int entry_wait_max = 0;

  function automatic err_flags_t model_flags_of(int num);
    foreach (mframes[f]) begin
      if (mframes[f].num == num) return mframes[f].stream_flags;
    end
    return '0;
  endfunction

  task automatic check_slot_flags(int s, err_flags_t flags);
    err_flags_t late;
    err_flags_t want;
    if (late_slot_num[s] < 0) return;
    late = '0;
    late.chirp_long = flags.chirp_long;
    late.excess_chirps = flags.excess_chirps;
    want = model_flags_of(late_slot_num[s]);
    if ((late & ~want) != '0) begin
      fail($sformatf("frame %0d in slot %0d takes late flags %h, its own are %h",
                     late_slot_num[s], s, late, want));
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      late_slot_flags = '{default: '0};
      late_slot_num   = '{-1, -1};
    end else begin
      if (err_valid && err_status_only) begin
        status_only_long += int'(err_flags.chirp_long);
        status_only_excess += int'(err_flags.excess_chirps);
      end else if (err_valid) begin
        late_slot_flags[err_slot] |= err_flags;
        slot_events++;
      end
      if (err_status_only && !err_valid) fail("status-only without an event");
      if (frame_start && frame_grant) begin
        check_slot_flags(int'(frame_slot), late_slot_flags[frame_slot]);
        late_slot_flags[frame_slot] = '0;
        late_slot_num[frame_slot] = int'(frame_num);
      end
    end
  end

  // Entries of slot 0, slot 1 and lost slots, taken in turn
  always @(posedge clk) begin
    if (rst_n) begin
      logic [2:0] pending;
      int sent;
      pending = 3'(u_dut.u_frame.late_pend);
      sent = !err_valid ? -1 : err_status_only ? 2 : int'(err_slot);
      entries_moved += int'(u_dut.u_frame.grant_moves);
      for (int e = 0; e < 3; e++) begin
        entry_wait[e] = (pending[e] && sent != e) ? entry_wait[e] + 1 : 0;
        if (entry_wait[e] > entry_wait_max) entry_wait_max = entry_wait[e];
        if (entry_wait[e] == 3) fail($sformatf("late flag entry %0d waits a third cycle", e));
      end
    end
  end

  task automatic check_late();
    for (int s = 0; s < 2; s++) check_slot_flags(s, late_slot_flags[s]);
    $display("late flags: %0d slot events, %0d status-only chirp_long, %0d excess_chirps",
             slot_events, status_only_long, status_only_excess);
    $display("late flags: %0d entries moved at a grant, longest wait %0d cycles", entries_moved,
             entry_wait_max);
  endtask

  task automatic check_frames();
    if (got_ends.size() != expected_ends.size()) begin
      fail($sformatf("%0d frame ends, expected %0d", got_ends.size(), expected_ends.size()));
    end
    foreach (expected_ends[i]) begin
      int f;
      int total = 0;
      f = expected_ends[i];
      for (int x = 0; x < NUM_RX; x++) total += mframes[f].sat_ch[x];
      if (i < got_ends.size()) begin
        if (got_ends[i] != mframes[f].num) begin
          fail($sformatf("frame end %0d for frame %0d, expected %0d", i, got_ends[i], mframes[f].num
               ));
        end
        if (got_end_sat[i] != total) begin
          fail($sformatf(
               "frame %0d saturation total %0d expected %0d", mframes[f].num, got_end_sat[i], total
               ));
        end
        for (int x = 0; x < NUM_RX; x++) begin
          int want;
          want = (mframes[f].sat_ch[x] > 65535) ? 65535 : mframes[f].sat_ch[x];
          if (int'(got_sat_counts[i][x]) != want) begin
            fail($sformatf(
                 "frame %0d ADC_SAT[%0d] %0d expected %0d",
                 mframes[f].num,
                 x,
                 got_sat_counts[i][x],
                 want
                 ));
          end
        end
      end
      if (got_frames_long.exists(
              mframes[f].num
          ) && got_frames_long[mframes[f].num] != int'(mframes[f].long_flag)) begin
        fail($sformatf(
             "frame %0d chirp_long %0d expected %0b",
             mframes[f].num,
             got_frames_long[mframes[f].num],
             mframes[f].long_flag
             ));
      end
    end
    if (got_aborts.size() != expected_aborts.size()) begin
      fail($sformatf("%0d aborts, expected %0d", got_aborts.size(), expected_aborts.size()));
    end
    foreach (expected_aborts[i]) begin
      mframe_t mf;
      mf = mframes[expected_aborts[i]];
      if (i < got_aborts.size() && got_aborts[i] != mf.num) begin
        fail($sformatf("abort of frame %0d, expected %0d", got_aborts[i], mf.num));
      end

      // The model follows no chirp of a frame that overflows, so only its reason is checked
      if (i < got_aborts.size()) begin
        abort_reason_t want;
        want = '{overflow: mf.overflow || mf.both, early_start: !mf.overflow};
        if (got_abort_reasons[i] != want) begin
          fail($sformatf("frame %0d abort reason %b, expected %b", mf.num, got_abort_reasons[i],
                         want));
        end
        if (!mf.overflow && got_abort_flags[i] != mf.stream_flags) begin
          fail($sformatf("frame %0d abort flags %h, expected %h", mf.num, got_abort_flags[i],
                         mf.stream_flags));
        end
        if (verbose) begin
          $display("abort of frame %0d: reason %b, flags %h", mf.num, got_abort_reasons[i],
                   got_abort_flags[i]);
        end
      end
    end
    if (expected_chirps.size() != 0 || check_key >= 0) begin
      fail($sformatf("%0d chirps never came out", expected_chirps.size() + (check_key >= 0)));
    end
  endtask

  // SCENARIOS
  int n_default = 128;
  int period;

  // A frame on every port with optional per-port changes
  typedef struct {
    int chirps;  // chirps sent per port
    int n;
    int skew[NUM_PORTS];
    int special_port;
    int special_chirp;
    chirp_shape_t special;
    bit ddm;
  } frame_plan_t;

  function automatic frame_plan_t plain_plan(int l_log2, int n);
    frame_plan_t fp;
    fp.chirps = NUM_TX << l_log2;
    fp.n = n;
    for (int p = 0; p < NUM_PORTS; p++) fp.skew[p] = 0;
    fp.special_port = -1;
    fp.special_chirp = -1;
    fp.special = normal_shape(n);
    fp.ddm = 1'b0;
    return fp;
  endfunction

  function automatic frame_plan_t ddm_plan(int l_log2, int n);
    frame_plan_t fp;
    fp = plain_plan(l_log2, n);
    fp.chirps = 1 << l_log2;
    fp.ddm = 1'b1;
    return fp;
  endfunction

  task automatic put_frame(frame_plan_t fp, int period_cycles);
    for (int p = 0; p < NUM_PORTS; p++) begin
      put_idle(p, fp.skew[p]);
      for (int c = 0; c < fp.chirps; c++) begin
        chirp_shape_t s;
        s = (p == fp.special_port && c == fp.special_chirp) ? fp.special : normal_shape(fp.n);
        put_chirp(p, data_frame, c, c == 0, s, period_cycles, fp.ddm);
      end
    end
    data_frame++;
    align_ports();
  endtask

  // Gap between frames, long enough for the last chirp to be read
  task automatic put_gap(int cycles);
    for (int p = 0; p < NUM_PORTS; p++) put_idle(p, cycles);
  endtask

  function automatic request_t req(bit grant, int n_log2, int l_log2, int timeout = 0,
                                   bit overflow = 0, bit both = 0, bit ddm = 0);
    request_t r;
    r.grant = grant;
    r.n_log2 = n_log2;
    r.l_log2 = l_log2;
    r.timeout = timeout;
    r.overflow = overflow;
    r.both = both;
    r.ddm = ddm;
    return r;
  endfunction

  task automatic run_framing();
    frame_plan_t fp;
    int n;
    n = n_default;
    period = n * NUM_RX + 64;

    // Normal frames, the second at twice the range size
    requests.push_back(req(1, 7, 1));
    put_frame(plain_plan(1, n), period);
    requests.push_back(req(1, 8, 1));
    put_frame(plain_plan(1, 2 * n), 2 * period);
    put_gap(2 * period);

    // Short chirp with TLAST
    requests.push_back(req(1, 7, 1));
    fp = plain_plan(1, n);
    fp.special_port = NUM_PORTS - 1;
    fp.special_chirp = 5;
    fp.special.beats = n - 40;
    put_frame(fp, period);

    // Lost TLAST in mid-frame: the last 10 beats and TLAST are missing
    requests.push_back(req(1, 7, 1));
    fp = plain_plan(1, n);
    fp.special_port = 0;
    fp.special_chirp = 9;
    fp.special.beats = n - 10;
    fp.special.tlast = 1'b0;
    put_frame(fp, period);

    // Lost TLAST on the last chirp, closed by the timeout
    requests.push_back(req(1, 7, 1, 200));
    fp = plain_plan(1, n);
    fp.special_port = NUM_PORTS - 1;
    fp.special_chirp = fp.chirps - 1;
    fp.special.beats = n - 10;
    fp.special.tlast = 1'b0;
    put_frame(fp, period);

    // Lost TLAST on the last chirp, closed by the next frame start
    requests.push_back(req(1, 7, 1));
    fp = plain_plan(1, n);
    fp.special_port = 0;
    fp.special_chirp = fp.chirps - 1;
    fp.special.beats = n - 10;
    fp.special.tlast = 1'b0;
    put_frame(fp, period);

    // Long chirp, 7 extra beats before TLAST
    requests.push_back(req(1, 7, 1));
    fp = plain_plan(1, n);
    fp.special_port = 0;
    fp.special_chirp = 3;
    fp.special.beats = n + 7;
    put_frame(fp, period);

    // Timeout in mid-chirp, the rest of the chirp is dropped as long
    requests.push_back(req(1, 7, 1, 100));
    fp = plain_plan(1, n);
    fp.special_port = NUM_PORTS - 1;
    fp.special_chirp = 7;
    fp.special.gap_at = 50;
    fp.special.gap = 150;
    put_frame(fp, period + 150);

    // Transmit slot out of sequence on one port
    requests.push_back(req(1, 7, 1));
    fp = plain_plan(1, n);
    fp.special_port = NUM_PORTS - 1;
    fp.special_chirp = 4;
    fp.special.tx = 9;
    put_frame(fp, period);

    // Early frame start after 10 of 24 chirps, then a good frame
    requests.push_back(req(1, 7, 1));
    fp = plain_plan(1, n);
    fp.chirps = 10;
    put_frame(fp, period);
    requests.push_back(req(1, 7, 1));
    put_frame(plain_plan(1, n), period);

    // Early frame starts after stream faults: a wrong transmit slot, a
    // short chirp, a long chirp, and a chirp cut off by the frame start
    // itself, which is not closed short. Each frame start aborts the frame
    // before it.
    requests.push_back(req(1, 7, 1));
    fp = plain_plan(1, n);
    fp.chirps = 10;
    fp.special_port = 0;
    fp.special_chirp = 4;
    fp.special.tx = 9;
    put_frame(fp, period);
    requests.push_back(req(1, 7, 1));
    fp = plain_plan(1, n);
    fp.chirps = 10;
    fp.special_port = NUM_PORTS - 1;
    fp.special_chirp = 5;
    fp.special.beats = n - 40;
    put_frame(fp, period);
    requests.push_back(req(1, 7, 1));
    fp = plain_plan(1, n);
    fp.chirps = 10;
    fp.special_port = 0;
    fp.special_chirp = 3;
    fp.special.beats = n + 7;
    put_frame(fp, period);
    requests.push_back(req(1, 7, 1));
    fp = plain_plan(1, n);
    fp.chirps = 10;
    fp.special_port = 0;
    fp.special_chirp = 9;
    fp.special.beats = n - 10;
    fp.special.tlast = 1'b0;
    put_frame(fp, period);
    for (int p = 0; p < NUM_PORTS; p++) begin
      repeat (period - n + 10 - 4) void'(port_items[p].pop_back());
    end
    requests.push_back(req(1, 7, 1));
    put_frame(plain_plan(1, n), period);

    // Excess chirps after the last one, then a good frame
    requests.push_back(req(1, 7, 1));
    fp = plain_plan(1, n);
    fp.chirps = fp.chirps + 3;
    put_frame(fp, period);
    requests.push_back(req(1, 7, 1));
    put_frame(plain_plan(1, n), period);

    // Reset in mid-frame while chirps are being read, then a frame start
    // in the first cycle after reset
    requests.push_back(req(1, 7, 1));
    fp = plain_plan(1, n);
    fp.chirps = 8;
    put_frame(fp, period);
    for (int p = 0; p < NUM_PORTS; p++) begin
      repeat (period - n - 20) void'(port_items[p].pop_back());
    end
    put_reset(4);
    requests.push_back(req(1, 7, 1));
    put_frame(plain_plan(1, n), period);

    // Refused frame, then a good one
    requests.push_back(req(0, 7, 1));
    put_frame(plain_plan(1, n), period);
    requests.push_back(req(1, 7, 1));
    put_frame(plain_plan(1, n), period);

    drive_all();
  endtask

  // Doppler-division MIMO frames of L chirps, all in transmit slot 0
  function automatic request_t ddm_req(int n_log2, int l_log2, int timeout = 0);
    return req(1, n_log2, l_log2, timeout, 0, 0, 1);
  endfunction

  task automatic run_ddm();
    frame_plan_t fp;
    int n;
    n = n_default;
    period = n * NUM_RX + 64;

    // A frame of 32 chirps, then TDM and DDM frames back to back
    requests.push_back(ddm_req(7, 5));
    put_frame(ddm_plan(5, n), period);
    requests.push_back(req(1, 7, 1));
    put_frame(plain_plan(1, n), period);
    requests.push_back(ddm_req(8, 3));
    put_frame(ddm_plan(3, 2 * n), 2 * period);
    put_gap(2 * period);
    requests.push_back(req(1, 7, 1));
    put_frame(plain_plan(1, n), period);

    // Slot 1 on one chirp of one port, where TDM would expect it
    requests.push_back(ddm_req(7, 4));
    fp = ddm_plan(4, n);
    fp.special_port = NUM_PORTS - 1;
    fp.special_chirp = 1;
    fp.special.tx = 1;
    put_frame(fp, period);

    // Slot 0 sequence in a TDM frame, wrong from its second chirp
    requests.push_back(req(1, 7, 1));
    fp = plain_plan(1, n);
    fp.special_port = 0;
    fp.special_chirp = 1;
    fp.special.tx = 0;
    put_frame(fp, period);

    // Short chirp with TLAST
    requests.push_back(ddm_req(7, 4));
    fp = ddm_plan(4, n);
    fp.special_port = 0;
    fp.special_chirp = 6;
    fp.special.beats = n - 40;
    put_frame(fp, period);

    // A chirp of one beat, opened and closed by the same beat
    requests.push_back(ddm_req(7, 3));
    fp = ddm_plan(3, n);
    fp.special_port = 0;
    fp.special_chirp = 2;
    fp.special.beats = 1;
    put_frame(fp, period);

    // Lost TLAST on the last chirp, closed by the timeout
    requests.push_back(ddm_req(7, 3, 200));
    fp = ddm_plan(3, n);
    fp.special_port = NUM_PORTS - 1;
    fp.special_chirp = fp.chirps - 1;
    fp.special.beats = n - 10;
    fp.special.tlast = 1'b0;
    put_frame(fp, period);

    // Frame marker before the L-th chirp, then a good frame
    requests.push_back(ddm_req(7, 4));
    fp = ddm_plan(4, n);
    fp.chirps = 15;
    put_frame(fp, period);
    requests.push_back(ddm_req(7, 4));
    put_frame(ddm_plan(4, n), period);

    // Excess chirps after the L-th, then a good frame
    requests.push_back(ddm_req(7, 3));
    fp = ddm_plan(3, n);
    fp.chirps = fp.chirps + 3;
    put_frame(fp, period);
    requests.push_back(ddm_req(7, 3));
    put_frame(ddm_plan(3, n), period);

    drive_all();
  endtask

  // The stream faults of a DDM frame on each port in turn
  task automatic run_ddm_ports();
    frame_plan_t fp;
    int n;
    n = n_default;
    period = n * NUM_RX + 64;

    for (int p = 0; p < NUM_PORTS; p++) begin
      // A chirp of one beat
      requests.push_back(ddm_req(7, 3));
      fp = ddm_plan(3, n);
      fp.special_port = p;
      fp.special_chirp = 2;
      fp.special.beats = 1;
      put_frame(fp, period);

      // Short chirp with TLAST
      requests.push_back(ddm_req(7, 3));
      fp = ddm_plan(3, n);
      fp.special_port = p;
      fp.special_chirp = 4;
      fp.special.beats = n - 40;
      put_frame(fp, period);

      // Lost TLAST in mid-frame, closed by the next chirp start
      requests.push_back(ddm_req(7, 3));
      fp = ddm_plan(3, n);
      fp.special_port = p;
      fp.special_chirp = 5;
      fp.special.beats = n - 10;
      fp.special.tlast = 1'b0;
      put_frame(fp, period);

      // Lost TLAST on the last chirp, closed by the timeout
      requests.push_back(ddm_req(7, 3, 200));
      fp = ddm_plan(3, n);
      fp.special_port = p;
      fp.special_chirp = fp.chirps - 1;
      fp.special.beats = n - 10;
      fp.special.tlast = 1'b0;
      put_frame(fp, period);

      // Long chirp, 7 extra beats before TLAST
      requests.push_back(ddm_req(7, 3));
      fp = ddm_plan(3, n);
      fp.special_port = p;
      fp.special_chirp = 3;
      fp.special.beats = n + 7;
      put_frame(fp, period);

      // Timeout in mid-chirp, the rest of the chirp dropped as long
      requests.push_back(ddm_req(7, 3, 100));
      fp = ddm_plan(3, n);
      fp.special_port = p;
      fp.special_chirp = 6;
      fp.special.gap_at = 50;
      fp.special.gap = 150;
      put_frame(fp, period + 150);
    end

    // Excess chirps, then a good frame
    requests.push_back(ddm_req(7, 3));
    fp = ddm_plan(3, n);
    fp.chirps = fp.chirps + 2;
    put_frame(fp, period);
    requests.push_back(ddm_req(7, 3));
    put_frame(ddm_plan(3, n), period);

    drive_all();
  endtask

  // Port skew against the chirp buffer limit 2T - A - F
  task automatic run_skew();
    frame_plan_t fp;
    int n;
    int limit;
    n = n_default;
    period = n * NUM_RX / 2 + 600;
    limit = 2 * period - n - n * NUM_RX / 2;
    ready_percent = 100;
    $display("skew limit %0d cycles at period %0d", limit, period);

    // Just inside: the last port trails by the limit less a margin
    requests.push_back(req(1, 7, 1));
    fp = plain_plan(1, n);
    fp.skew[NUM_PORTS-1] = limit - 16;
    if (NUM_PORTS == 1) fp.skew[0] = 0;
    put_frame(fp, period);
    put_idle(0, 2 * period);
    align_ports();

    // Two frames back to back with the same skew, so the leading ports start
    // the second frame while the last port still finishes the first
    requests.push_back(req(1, 7, 1));
    requests.push_back(req(1, 7, 1));
    for (int p = 0; p < NUM_PORTS; p++) begin
      put_idle(p, (p == NUM_PORTS - 1 && NUM_PORTS > 1) ? limit - 16 : 0);
      for (int f = 0; f < 2; f++) begin
        for (int c = 0; c < (NUM_TX << 1); c++) begin
          put_chirp(p, data_frame + f, c, c == 0, normal_shape(n), period);
        end
      end
    end
    data_frame += 2;
    align_ports();
    put_gap(2 * period);

    // Just outside: overflow aborts the frame
    requests.push_back(req(1, 7, 1, 0, NUM_PORTS > 1));
    fp = plain_plan(1, n);
    fp.skew[NUM_PORTS-1] = limit + 16;
    if (NUM_PORTS == 1) fp.skew[0] = 0;
    put_frame(fp, period);
    put_idle(0, 2 * period);
    align_ports();

    // And the next frame is good
    requests.push_back(req(1, 7, 1));
    put_frame(plain_plan(1, n), period);
    drive_all();
  endtask

  // Both abort reasons in one cycle. The last port trails by the skew limit
  // plus half a read time, so chirp 0 is still being read when the leading
  // ports start chirp 2 into its half. In that cycle the last port, which has
  // sent only chirp 0, starts the next frame. The overflowing half is being
  // read, so the frame-start abort cannot free it. The leading ports join the
  // next frame one chirp period later, inside the skew limit.
  task automatic run_both();
    int n;
    int lag;
    int last;
    n = n_default;
    period = n * NUM_RX / 2 + 600;
    lag = 2 * period - n - n * NUM_RX / 4;
    last = NUM_PORTS - 1;
    ready_percent = 100;
    if (NUM_PORTS < 2) $fatal(1, "TEST FAILED both abort reasons need two ports");
    $display("last port %0d cycles behind at period %0d", lag, period);

    requests.push_back(req(1, 7, 1, 0, 0, 1));
    requests.push_back(req(1, 7, 1));
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p == last) begin
        put_idle(p, lag);
        put_chirp(p, data_frame, 0, 1'b1, normal_shape(n), 2 * period - lag);
      end else begin
        for (int c = 0; c < 3; c++) put_chirp(p, data_frame, c, c == 0, normal_shape(n), period);
      end
      for (int c = 0; c < (NUM_TX << 1); c++) begin
        put_chirp(p, data_frame + 1, c, c == 0, normal_shape(n), period);
      end
    end
    data_frame += 2;
    align_ports();
    put_gap(2 * period);
    drive_all();
  endtask

  // Late flags of a frame whose slot is granted again. Part one: frame F
  // completes in slot 0, the leading ports start H in slot 0, and the last
  // port sends a stray beat and an excess chirp for F before it joins H 60
  // cycles later. The next frame start aborts H, whose stream flags must not
  // hold them. Part two: X takes slot 0 and Y slot 1 while the last port
  // trails in X, and never enters Y, so port 0 stops after one chirp of Y and
  // aborts it with Z's frame start. The last port streams stray beats for X
  // into Z's grant of slot 0, so its entry is pending at the grant, while
  // port 2 adds flags of Y.
  task automatic put_stray(int p);
    port_items[p].push_back(beat_item(p, data_frame, 0, 0, 1'b0, 1'b0, 0, 1'b0));
  endtask

  task automatic put_idle_to(int p, int position);
    if (port_items[p].size() > position) $fatal(1, "TEST FAILED port %0d past item %0d", p, position);
    put_idle(p, position - port_items[p].size());
  endtask

  task automatic run_late();
    int n;
    int last;
    int start;
    n = n_default;
    period = n * NUM_RX + 64;
    last = NUM_PORTS - 1;
    if (NUM_PORTS < 3) $fatal(1, "TEST FAILED the late flag scenario needs three ports");

    // F, then H with the last port 60 items behind
    requests.push_back(ddm_req(7, 1));
    put_frame(ddm_plan(1, n), period);
    put_gap(period);
    requests.push_back(ddm_req(7, 2));
    start = port_items[0].size();
    for (int p = 0; p < last; p++) begin
      for (int c = 0; c < 2; c++) put_chirp(p, data_frame, c, c == 0, normal_shape(n), period, 1);
    end
    put_idle_to(last, start + 12);
    put_stray(last);
    put_idle_to(last, start + 20);
    port_items[last].push_back(beat_item(last, data_frame, 0, 0, 1'b0, 1'b1, 0, 1'b0));
    put_stray(last);
    put_idle_to(last, start + 60);
    for (int c = 0; c < 2; c++) put_chirp(last, data_frame, c, c == 0, normal_shape(n), period, 1);
    data_frame++;

    // J aborts H after two of its four chirps
    requests.push_back(ddm_req(7, 1));
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < 2; c++) put_chirp(p, data_frame, c, c == 0, normal_shape(n), period, 1);
    end
    data_frame++;
    align_ports();
    put_gap(period);

    // X in slot 0, with the last port 100 items behind, so that Y takes slot 1
    requests.push_back(ddm_req(7, 1));
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p == last) put_idle(p, 100);
      put_chirp(p, data_frame, 0, 1'b1, normal_shape(n), period, 1);
      put_chirp(p, data_frame, 1, 1'b0, normal_shape(n), n, 1);
    end
    data_frame++;
    requests.push_back(ddm_req(7, 1));
    for (int p = 0; p < last; p++) begin
      for (int c = 0; c < (p == 0 ? 1 : 2); c++) begin
        put_chirp(p, data_frame, c, c == 0, normal_shape(n), period, 1);
      end
    end
    data_frame++;

    // Z in slot 0 at item start, where port 0 aborts Y
    start = 0;
    for (int p = 0; p < last; p++) begin
      if (port_items[p].size() > start) start = port_items[p].size();
    end
    start += 20;
    put_idle_to(last - 1, start - 4);
    put_stray(last - 1);
    put_idle(last - 1, 1);
    put_stray(last - 1);
    put_idle_to(last, start - 10);
    repeat (16) put_stray(last);
    put_idle_to(last, start + 10);
    port_items[last].push_back(beat_item(last, data_frame, 0, 0, 1'b0, 1'b1, 0, 1'b0));
    put_stray(last);
    put_idle_to(last, start + 40);
    requests.push_back(ddm_req(7, 1));
    for (int p = 0; p < NUM_PORTS; p++) begin
      put_idle_to(p, p == last ? start + 40 : start);
      for (int c = 0; c < 2; c++) put_chirp(p, data_frame, c, c == 0, normal_shape(n), period, 1);
    end
    data_frame++;
    align_ports();
    put_gap(period);
    drive_all();
  endtask

  // Random single and double errors, and continuous runs, written into
  // chirps that pause on every port while the injection is armed or disarmed
  localparam int unsigned ECC_GAP = 14;
  localparam int unsigned ECC_ARM_AT = 7;  // items into a gap, clear of writes on both sides

  function automatic ecc_inject_t random_inject(bit continuous);
    ecc_inject_t cfg;
    cfg = '0;
    cfg.armed = 1'b1;
    cfg.continuous = continuous;
    cfg.two_bits = $urandom_range(99) < 50;
    cfg.bit_a = ECC_BIT_W'($urandom_range(CODE_W - 1));
    do cfg.bit_b = ECC_BIT_W'($urandom_range(CODE_W - 1)); while (cfg.bit_b == cfg.bit_a);
    return cfg;
  endfunction

  task automatic put_ecc_chirp(int frame, int chirp, bit fs, int n, int chirp_period);
    int kind;
    int gap_at[$];
    int base;
    kind = $urandom_range(99);
    if (kind < 25) begin
      gap_at.push_back($urandom_range(n - 8, 4));
    end else if (kind < 50) begin
      gap_at.push_back($urandom_range(n / 2, 4));
      gap_at.push_back($urandom_range(n - 4, n / 2 + 4));
    end
    align_ports();
    base = port_items[0].size();
    for (int p = 0; p < NUM_PORTS; p++) begin
      int used = 0;
      int tx;
      tx = chirp % NUM_TX;
      for (int k = 0; k < n; k++) begin
        foreach (gap_at[g]) begin
          if (k == gap_at[g]) begin
            int extra;
            extra = $urandom_range(3);
            put_idle(p, ECC_GAP + extra);
            used += ECC_GAP + extra;
          end
        end
        port_items[p].push_back(
            beat_item(p, frame, chirp, k, fs && k == 0, k == 0, tx, k == n - 1));
        used++;
      end
      put_idle(p, chirp_period - used);
    end
    // Arm at the first gap, and with two gaps run continuously until the second
    if (gap_at.size() == 1) begin
      inject_at[base+gap_at[0]+ECC_ARM_AT] = random_inject(1'b0);
    end else if (gap_at.size() == 2) begin
      inject_at[base+gap_at[0]+ECC_ARM_AT] = random_inject(1'b1);
      inject_at[base+gap_at[1]+ECC_GAP+ECC_ARM_AT+3] = '0;
    end
  endtask

  task automatic run_ecc();
    int n;
    n = n_default;
    period = n * NUM_RX + 64 + 2 * (ECC_GAP + 3);
    for (int f = 0; f < 3; f++) begin
      requests.push_back(req(1, 7, 1));
      for (int c = 0; c < (NUM_TX << 1); c++) put_ecc_chirp(data_frame, c, c == 0, n, period);
      data_frame++;
    end
    drive_all();
  endtask

  // Read rate: 512-sample chirps read out with the consumer always ready
  task automatic run_rate();
    int n;
    n = 512;
    period = n * NUM_RX / 2 + n + 64;
    ready_percent = 100;
    requests.push_back(req(1, 9, 1));
    put_frame(plain_plan(1, n), period);
    drive_all();
  endtask

`include "dv/unit/ingress/tb_ingress_gone.svh"

  // MAIN
  initial begin
    string scenario;
    ecc_inject = '0;
    tvalid = '0;
    tdata  = '0;
    tuser  = '0;
    tlast  = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      mports[p].state  = 0;
      mports[p].frame  = -1;
      mports[p].open   = 0;
      mports[p].behind = 0;
      mports[p].excess = 0;
      mports[p].idle   = 0;
      mports[p].count  = 0;
      mports[p].chirp  = 0;
    end
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "framing";
    verbose = $test$plusargs("verbose");
    process::self().srandom(32'd1);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    case (scenario)
      "framing": run_framing();
      "skew": run_skew();
      "both": run_both();
      "ecc": run_ecc();
      "rate": run_rate();
      "ddm": run_ddm();
      "ddm_ports": run_ddm_ports();
      "late": run_late();
      "gone_abort": run_gone_abort();
      "gone_raise": run_gone_raise();
      "gone_entries": run_gone_entries();
      "gone_start_flags": run_gone_start_flags();
      "gone_second_request": run_gone_second_request();
      "gone_two_grants": run_gone_two_grants();
      "late_stream": run_late_stream();
      default: $fatal(1, "TEST FAILED unknown scenario %s", scenario);
    endcase

    // Drain
    repeat (6 * period) @(posedge clk);
    check_late_events();
    check_late_counts();
    check_gone_steps();
    check_frames();
    check_ecc();
    check_late();
    if (scenario == "late") begin
      if (status_only_long < 2 || status_only_excess < 2) begin
        fail("late flags of frames without their slot were not all sent as status-only");
      end
      if (entries_moved == 0) fail("no slot entry was pending at its grant");
    end
    $display("longest chirp read out in %0d cycles", chirp_span_max);
    if (scenario == "rate" && chirp_span_max != longint'(NUM_PAIRS << 9)) begin
      fail($sformatf("chirp read out in %0d cycles, expected %0d", chirp_span_max, NUM_PAIRS << 9));
    end
    $display(
        "%0d chirps checked, %0d beats of aborted frames skipped, %0d frames ended, %0d aborted",
        chirps_checked, beats_skipped, got_ends.size(), got_aborts.size());
    $display("%0d requests announced a cycle ahead, %0d joining frame starts without one",
             requests_foretold, joins_unannounced);
    if (requests_foretold != stub_requests) begin
      fail($sformatf("%0d requests announced for %0d requests", requests_foretold, stub_requests));
    end
    if (busy) fail("busy after the last frame");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
