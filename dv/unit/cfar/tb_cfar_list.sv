// CFAR and detection list against the reference model, with stalls, resets and back-to-back frames.
module tb_cfar_list;
  import sgr_pkg::*;

  localparam int unsigned STALL_CYCLES = 400_000;  // no handshake on either side
  localparam int unsigned NO_RESET = 32'hffff_ffff;
  localparam real RATE_LIMIT = 8.0;  // cycles per cell

  logic              clk;
  logic              rst_n;

  frame_ctx_t  [1:0] ctx;
  logic              pow_valid;
  logic              pow_ready;
  power_beat_t       pow_beat;
  logic              mid_valid;
  logic              mid_ready;
  det_beat_t         mid_beat;
  logic              out_valid;
  logic              out_ready;
  det_beat_t         out_beat;

  sgr_cfar u_cfar (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .ctx_i      (ctx),
    .pow_valid_i(pow_valid),
    .pow_ready_o(pow_ready),
    .pow_i      (pow_beat),
    .det_valid_o(mid_valid),
    .det_ready_i(mid_ready),
    .det_o      (mid_beat)
  );

  sgr_det_list u_list (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .in_valid_i (mid_valid),
    .in_ready_o (mid_ready),
    .in_i       (mid_beat),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready),
    .out_o      (out_beat)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if ((pow_valid && pow_ready) || (out_valid && out_ready)) last_progress <= cycle;
  end

  int unsigned errors = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 40) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // EXPECTED STREAM
  typedef struct {
    int unsigned     kind;
    int unsigned     frame;
    int unsigned     slot;
    int unsigned     range;
    int unsigned     doppler;
    longint unsigned power;
    longint unsigned noise;
    int unsigned     dropped;
  } expect_t;

  expect_t expected[$];
  bit ended[int unsigned];  // END token seen, or frame cut by reset
  longint unsigned end_cycle[int unsigned];
  int unsigned checked = 0;

  task automatic load_expected(string path);
    int fd;
    expect_t e;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "TEST FAILED cannot open %s", path);
    while ($fscanf(
        fd,
        "%h %h %h %h %h %h %h %h",
        e.kind,
        e.frame,
        e.slot,
        e.range,
        e.doppler,
        e.power,
        e.noise,
        e.dropped
    ) == 8) begin
      expected.push_back(e);
    end
    $fclose(fd);
  endtask

  function automatic bit beat_matches(expect_t e, det_beat_t beat);
    if (int'(beat.kind) != e.kind || beat.frame != e.frame[FRAME_W-1:0] || beat.slot != e.slot[0])
      return 1'b0;
    if (e.kind == 1 && (beat.det.range != e.range[RANGE_W-1:0] || beat.det.doppler != e.doppler[LOOP_W-1:0]
                        || beat.det.power != e.power[31:0] || beat.det.noise != e.noise[31:0]))
      return 1'b0;
    if (e.kind == 2 && beat.dropped != e.dropped[15:0]) return 1'b0;
    return 1'b1;
  endfunction

  // OUTPUT CHECK
  // Each START token realigns the expected stream, so one bad frame does not hide the next.
  int unsigned ready_percent = 70;
  int unsigned frame_errors[int unsigned];
  string frame_name[int unsigned];

  function automatic void frame_error(int unsigned frame, string message);
    if (!frame_errors.exists(frame)) frame_errors[frame] = 0;
    frame_errors[frame]++;
    if (frame_errors[frame] <= 3) fail(message);
    else errors++;
  endfunction

  function automatic bit start_due(logic [FRAME_W-1:0] frame);
    foreach (expected[i])
    if (expected[i].kind == 0 && expected[i].frame[FRAME_W-1:0] == frame) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      expect_t e;
      if (out_beat.kind == TOKEN_END) begin
        ended[out_beat.frame] = 1'b1;
        end_cycle[out_beat.frame] = cycle;
      end
      if (out_beat.kind == TOKEN_START && start_due(out_beat.frame)) begin
        while (!(expected[0].kind == 0 && expected[0].frame[FRAME_W-1:0] == out_beat.frame)) begin
          e = expected.pop_front();
          frame_error(
              e.frame, $sformatf(
              "frame %0d beat kind %0d r %0d d %0d missing", e.frame, e.kind, e.range, e.doppler));
        end
      end
      if (expected.size() == 0 || (out_beat.kind != TOKEN_START && expected[0].kind == 0)) begin
        frame_error(out_beat.frame, $sformatf(
                    "frame %0d extra beat kind %0d r %0d d %0d p %0h n %0h",
                    out_beat.frame,
                    out_beat.kind,
                    out_beat.det.range,
                    out_beat.det.doppler,
                    out_beat.det.power,
                    out_beat.det.noise
                    ));
      end else begin
        e = expected.pop_front();
        checked++;
        if (!beat_matches(e, out_beat)) begin
          frame_error(e.frame, $sformatf(
                      {
                        "frame %0d expected kind %0d r %0d d %0d p %0h n %0h dropped %0d, ",
                        "observed kind %0d frame %0d r %0d d %0d p %0h n %0h dropped %0d"
                      },
                      e.frame,
                      e.kind,
                      e.range,
                      e.doppler,
                      e.power,
                      e.noise,
                      e.dropped,
                      out_beat.kind,
                      out_beat.frame,
                      out_beat.det.range,
                      out_beat.det.doppler,
                      out_beat.det.power,
                      out_beat.det.noise,
                      out_beat.dropped
                      ));
        end
      end
    end
  end

  always @(posedge clk) out_ready <= ($urandom_range(99) < ready_percent);

  // No beat leaves the unit in reset. An input ready in reset is only noted, because the
  // upstream unit shares the reset and offers nothing then.
  bit started = 1'b0;
  int unsigned reset_ready_cycles = 0;
  always @(posedge clk) begin
    if (started && !rst_n && out_valid) fail("out_valid in reset");
    if (started && !rst_n && pow_ready) reset_ready_cycles++;
  end

  always @(posedge clk) begin
    if (cycle - last_progress > STALL_CYCLES) begin
      $display("TEST FAILED no handshake for %0d cycles, %0d beats still expected, next frame %0d",
               STALL_CYCLES, expected.size(), expected.size() != 0 ? expected[0].frame : 0);
      $fatal(1, "stall");
    end
  end

  // INPUT DRIVER
  // Beats change on the falling edge and fired_q says whether the rising edge took the last one.
  logic fired_q;
  always @(posedge clk) fired_q <= pow_valid && pow_ready;

  typedef struct {
    int unsigned slot;
    int unsigned number;
    int unsigned n_log2;
    int unsigned l_log2;
    int unsigned doppler_en;
    int unsigned range_en;
    int unsigned peak_en;
    int unsigned mode;
    int unsigned gd;
    int unsigned td;
    int unsigned gr;
    int unsigned tr;
    int unsigned os_k;
    int unsigned alpha_d;
    int unsigned alpha_r;
    int unsigned gap_percent;
    int unsigned ready_percent;
    int unsigned reset_at;
    int unsigned rate;
    int unsigned back_to_back;
    int unsigned mimo;
    int unsigned ddm_bands;
  } frame_opt_t;

  int unsigned last_on_slot[2];
  bit used_slot[2];
  int unsigned frames_driven = 0;
  int unsigned overlapped = 0;  // first cell offered before the previous frame's END
  int unsigned taken_early = 0;  // and accepted before it
  int unsigned resets = 0;
  real cycles_per_cell = 0.0;
  int unsigned want_frames, want_overlaps, want_rates;

  task automatic set_context(frame_opt_t f);
    frame_ctx_t c;
    c                      = '0;
    c.frame                = f.number[FRAME_W-1:0];
    c.prof.n_log2          = f.n_log2[NLOG2_W-1:0];
    c.prof.l_log2          = f.l_log2[NLOG2_W-1:0];
    c.prof.cfar_doppler_en = f.doppler_en[0];
    c.prof.cfar_range_en   = f.range_en[0];
    c.prof.cfar_peak_en    = f.peak_en[0];
    c.prof.cfar_mode       = cfar_mode_e'(f.mode[1:0]);
    c.prof.cfar_gd         = f.gd[2:0];
    c.prof.cfar_td         = f.td[4:0];
    c.prof.cfar_gr         = f.gr[2:0];
    c.prof.cfar_tr         = f.tr[4:0];
    c.prof.cfar_os_k       = f.os_k[5:0];
    c.prof.cfar_alpha_d    = f.alpha_d[15:0];
    c.prof.cfar_alpha_r    = f.alpha_r[15:0];
    c.prof.mimo            = mimo_e'(f.mimo[0]);
    c.prof.ddm_bands       = f.ddm_bands[2:0];
    ctx[f.slot]            = c;
  endtask

  task automatic reset_unit(int unsigned number);
    pow_valid = 1'b0;
    rst_n     = 1'b0;
    repeat (3) @(negedge clk);

    // drop what the cut frame still owed
    for (int i = expected.size() - 1; i >= 0; i--) begin
      if (expected[i].frame == number) expected.delete(i);
    end
    ended[number] = 1'b1;
    resets++;
  endtask

  task automatic drive_frames(string path);
    int fd;
    string word;
    frame_opt_t f;
    int unsigned rows, loops, accepted, read_count, first_cycle;
    longint unsigned value;
    bit cut;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "TEST FAILED cannot open %s", path);
    while ($fscanf(
        fd, "%s", word
    ) == 1 && word == "frame") begin
      if ($fscanf(
              fd,
              "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
              f.slot,
              f.number,
              f.n_log2,
              f.l_log2,
              f.doppler_en,
              f.range_en,
              f.peak_en,
              f.mode,
              f.gd,
              f.td,
              f.gr,
              f.tr,
              f.os_k,
              f.alpha_d,
              f.alpha_r,
              f.gap_percent,
              f.ready_percent,
              f.reset_at,
              f.rate,
              f.back_to_back,
              f.mimo,
              f.ddm_bands
          ) != 22) begin
        $fatal(1, "TEST FAILED frame line not parsed");
      end
      rows  = 1 << f.n_log2;
      loops = 1 << (f.mimo != 0 ? f.l_log2 - f.ddm_bands : f.l_log2);

      // A slot's context changes only after its previous frame has left the list
      while (used_slot[f.slot] && !ended.exists(last_on_slot[f.slot])) @(negedge clk);
      // A reset cuts only its own frame
      while (f.reset_at != NO_RESET && expected.size() != 0 && expected[0].frame != f.number)
      @(negedge clk);
      last_on_slot[f.slot] = f.number;
      used_slot[f.slot]    = 1'b1;
      set_context(f);
      frame_name[f.number] = $sformatf(
          "%s%s doppler %0d range %0d peak %0d, Gr %0d Tr %0d k %0d",
          f.mimo != 0 ? $sformatf("DDM F %0d, ", 1 << (f.l_log2 - f.ddm_bands)) : "",
          f.mode == 0 ? "CA" : f.mode == 1 ? "GO" : "SO",
          f.doppler_en,
          f.range_en,
          f.peak_en,
          f.gr,
          f.tr,
          f.os_k
      );
      ready_percent = f.ready_percent;
      accepted = 0;
      read_count = 0;
      cut = 1'b0;
      first_cycle = 0;

      for (int r = 0; r < rows && !cut; r++) begin
        for (int d = 0; d < loops; d++) begin
          void'($fscanf(fd, "%h", value));
          read_count++;
          if (cut) continue;
          while ($urandom_range(
              99
          ) < f.gap_percent) begin
            pow_valid = 1'b0;
            @(negedge clk);
          end
          pow_beat.frame    = f.number[FRAME_W-1:0];
          pow_beat.slot     = f.slot[0];
          pow_beat.range    = RANGE_W'(r);
          pow_beat.doppler  = LOOP_W'(d);
          pow_beat.last_bin = (d == loops - 1);
          pow_beat.last_row = (r == rows - 1);
          pow_beat.power    = value[31:0];
          pow_valid         = 1'b1;
          if (accepted == 0 && f.back_to_back && !ended.exists(f.number - 1)) overlapped++;
          do @(negedge clk); while (!fired_q);
          accepted++;
          if (accepted == 1) begin
            first_cycle = cycle;
            if (f.back_to_back && !ended.exists(f.number - 1)) taken_early++;
          end
          if (accepted == f.reset_at) begin
            reset_unit(f.number);
            cut = 1'b1;
          end
        end
      end
      // skip the rest of a cut frame in the file
      for (int i = read_count; i < rows * loops; i++) void'($fscanf(fd, "%h", value));
      pow_valid = 1'b0;
      if (cut) rst_n = 1'b1;  // the next frame is offered in the first cycle out of reset

      // The rate runs from the first cell in to the END token out, so the rows that the
      // row memory takes ahead of the decisions do not flatter it.
      if (f.rate) begin
        while (!ended.exists(f.number)) @(negedge clk);
        cycles_per_cell = real'(end_cycle[f.number] - first_cycle) / real'(rows * loops);
        $display(
            "sustained rate %0.3f cycles per cell over %0d cells, every test on, Tr %0d, Td %0d, %s %0d",
            cycles_per_cell, rows * loops, f.tr, f.td, f.mimo != 0 ? "F" : "L", loops);
        if (cycles_per_cell > RATE_LIMIT)
          fail($sformatf("rate %0.3f cycles per cell above %0.1f", cycles_per_cell, RATE_LIMIT));
      end
      frames_driven++;
    end
    if (word != "end" || $fscanf(fd, "%h %h %h", want_frames, want_overlaps, want_rates) != 3) begin
      $fatal(1, "TEST FAILED frame file does not end with its counts");
    end
    $fclose(fd);
  endtask

  string dir;
  initial begin
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    process::self().srandom(17);
    ctx       = '0;
    pow_valid = 1'b0;
    pow_beat  = '0;
    rst_n     = 1'b0;
    load_expected({dir, "/expected.txt"});
    repeat (3) @(posedge clk);
    started = 1'b1;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    drive_frames({dir, "/frames.txt"});
    while (expected.size() != 0) @(negedge clk);
    repeat (50) @(posedge clk);

    $display("%0d frames, %0d list beats checked, %0d resets", frames_driven, checked, resets);
    $display("%0d back-to-back frames offered and %0d taken before the previous frame's END token",
             overlapped, taken_early);
    if (reset_ready_cycles != 0)
      $display("note: pow_ready high in %0d cycles of reset", reset_ready_cycles);
    if (overlapped != want_overlaps)
      fail("back-to-back frames did not meet the previous frame's last rows");
    if (frames_driven != want_frames)
      fail($sformatf("%0d frames driven, %0d in the file", frames_driven, want_frames));
    if (want_rates != 0 && cycles_per_cell == 0.0) fail("rate frame not run");
    if (out_valid) fail("beat left after the last frame");
    foreach (frame_errors[frame]) begin
      $display("frame %0d (%s): %0d mismatches", frame, frame_name[frame], frame_errors[frame]);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
