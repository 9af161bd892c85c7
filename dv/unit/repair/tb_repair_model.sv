// Interference repair against the reference model: bursts, saved channel state, frame counts and reset.
module tb_repair_model;
  import sgr_pkg::*;

  localparam int unsigned STALL_CYCLES = 200_000;
  localparam int unsigned NO_RESET = 65535;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;

  always #1 clk = !clk;

  // DUT
  frame_ctx_t    [        1:0] ctx;
  logic                        in_valid;
  logic                        in_ready;
  pair_beat_t                  in_beat;
  logic                        out_valid;
  logic                        out_ready;
  lane_beat_t                  out_beat;
  logic                        rwin_rd_en;
  logic                        rwin_bank;
  logic          [RANGE_W-1:0] rwin_addr;
  logic          [       15:0] rwin_data;
  logic                        count_valid;
  repair_count_t               count;

  // The count ports are connected before the unit has them, so that the test builds and the
  // missing counts fail as a check.
  /* verilator lint_off PINNOTFOUND */
  sgr_repair u_dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .ctx_i               (ctx),
    .in_valid_i          (in_valid),
    .in_ready_o          (in_ready),
    .in_i                (in_beat),
    .out_valid_o         (out_valid),
    .out_ready_i         (out_ready),
    .out_o               (out_beat),
    .rwin_rd_en_o        (rwin_rd_en),
    .rwin_bank_o         (rwin_bank),
    .rwin_addr_o         (rwin_addr),
    .rwin_data_i         (rwin_data),
    .repair_count_valid_o(count_valid),
    .repair_count_o      (count)
  );
  /* verilator lint_on PINNOTFOUND */

  int errors = 0;
  int frame_errors[int unsigned];

  function automatic void fail(input string message);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void frame_fail(int unsigned frame, input string message);
    if (!frame_errors.exists(frame)) frame_errors[frame] = 0;
    frame_errors[frame]++;
    fail(message);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if ((in_valid && in_ready) || (out_valid && out_ready)) last_progress <= cycle;
    if (cycle - last_progress > STALL_CYCLES) begin
      $display("TEST FAILED no handshake for %0d cycles", STALL_CYCLES);
      $fatal(1, "stall");
    end
  end

  // WINDOW TABLE
  // One-cycle registered read, scrambled in cycles without a read
  logic [15:0] window[2][RANGE_MAX];

  always @(posedge clk) begin
    if (rwin_rd_en) rwin_data <= window[rwin_bank][rwin_addr];
    else rwin_data <= 16'($urandom);
  end

  // STIMULUS AND EXPECTED DATA
  typedef struct {
    int unsigned number;
    int unsigned slot;
    int unsigned n_log2;
    int unsigned bank;
    int unsigned enable;
    int unsigned thresh;
    int unsigned taper;
    int unsigned max_burst;
    int unsigned chirps;
    int unsigned gap_percent;
    int unsigned ready_percent;
    int unsigned reset_chirp;
    int unsigned reset_pair;
    int unsigned reset_index;
    int unsigned first_beat;  // index into beats
    int unsigned beat_count;
  } frame_t;

  typedef struct {
    bit              is_count;
    int unsigned     frame;
    int unsigned     slot;
    int unsigned     chirp;
    int unsigned     pair;
    int unsigned     index;
    int sample[4];              // I0 Q0 I1 Q1
    int unsigned     overflow;
    int unsigned     last;
    longint unsigned runs;
    longint unsigned zeroed;
  } want_t;

  frame_t      frames   [$];
  pair_beat_t  beats    [$];
  want_t       wants    [$];  // output beats
  want_t       counts   [$];  // frame counts
  int unsigned outs_left[int unsigned];  // output beats still due per frame

  task automatic load(string dir);
    int fd;
    int unsigned value;
    string word;
    frame_t f;
    int sums[4];
    int s[4];
    want_t w;

    fd = $fopen({dir, "/window.txt"}, "r");
    if (fd == 0) $fatal(1, "TEST FAILED cannot open window.txt");
    for (int bank = 0; bank < 2; bank++) begin
      for (int i = 0; i < RANGE_MAX; i++) begin
        if ($fscanf(fd, "%h", value) != 1) $fatal(1, "TEST FAILED short window.txt");
        window[bank][i] = value[15:0];
      end
    end
    $fclose(fd);

    fd = $fopen({dir, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "TEST FAILED cannot open stim.txt");
    while ($fscanf(
        fd, "%s", word
    ) == 1 && word == "frame") begin
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              f.number,
              f.slot,
              f.n_log2,
              f.bank,
              f.enable,
              f.thresh,
              f.taper,
              f.max_burst,
              f.chirps,
              f.gap_percent,
              f.ready_percent,
              f.reset_chirp,
              f.reset_pair,
              f.reset_index
          ) != 14) begin
        $fatal(1, "TEST FAILED frame line not parsed");
      end
      f.first_beat = beats.size();
      for (int c = 0; c < f.chirps; c++) begin
        for (int p = 0; p < NUM_PAIRS; p++) begin
          if ($fscanf(
                  fd, "%s %d %d %d %d", word, sums[0], sums[1], sums[2], sums[3]
              ) != 5 || word != "pair") begin
            $fatal(1, "TEST FAILED pair line not parsed");
          end
          for (int k = 0; k < (1 << f.n_log2); k++) begin
            pair_beat_t b;
            if ($fscanf(fd, "%d %d %d %d", s[0], s[1], s[2], s[3]) != 4)
              $fatal(1, "TEST FAILED sample line");
            b                 = '0;
            b.desc.frame      = FRAME_W'(f.number);
            b.desc.slot       = f.slot[0];
            b.desc.chirp      = CHIRP_W'(c);
            b.desc.loop       = LOOP_W'(c / NUM_TX);
            b.desc.tx         = TX_W'(c % NUM_TX);
            b.desc.n_log2     = NLOG2_W'(f.n_log2);
            b.desc.last_chirp = c == f.chirps - 1;
            b.pair            = PAIR_W'(p);
            b.index           = RANGE_W'(k);
            b.last            = p == NUM_PAIRS - 1 && k == (1 << f.n_log2) - 1;
            b.sum_i[0]        = SUM_W'(sums[0]);
            b.sum_i[1]        = SUM_W'(sums[1]);
            b.sum_q[0]        = SUM_W'(sums[2]);
            b.sum_q[1]        = SUM_W'(sums[3]);
            b.sample[0].i     = 16'(s[0]);
            b.sample[0].q     = 16'(s[1]);
            b.sample[1].i     = 16'(s[2]);
            b.sample[1].q     = 16'(s[3]);
            beats.push_back(b);
          end
        end
      end
      f.beat_count = beats.size() - f.first_beat;
      frames.push_back(f);
    end
    if (word != "end") $fatal(1, "TEST FAILED stim.txt does not end with end");
    $fclose(fd);

    fd = $fopen({dir, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "TEST FAILED cannot open expect.txt");
    while ($fscanf(
        fd, "%s", word
    ) == 1) begin
      w = '{default: 0};
      if (word == "out") begin
        if ($fscanf(
                fd,
                "%d %d %d %d %d %d %d %d %d %d",
                w.frame,
                w.chirp,
                w.pair,
                w.index,
                w.sample[0],
                w.sample[1],
                w.sample[2],
                w.sample[3],
                w.overflow,
                w.last
            ) != 10) begin
          $fatal(1, "TEST FAILED out line not parsed");
        end
        if (!outs_left.exists(w.frame)) outs_left[w.frame] = 0;
        outs_left[w.frame]++;
        wants.push_back(w);
      end else if (word == "count") begin
        w.is_count = 1'b1;
        if ($fscanf(fd, "%d %d %d %d", w.frame, w.slot, w.runs, w.zeroed) != 4) begin
          $fatal(1, "TEST FAILED count line not parsed");
        end
        counts.push_back(w);
      end else begin
        $fatal(1, "TEST FAILED unknown line %s in expect.txt", word);
      end
    end
    $fclose(fd);
  endtask

  // OUTPUT CHECK
  int ready_percent = 70;
  int beats_checked = 0;
  int counts_checked = 0;
  int unsigned reset_frame = 0;
  int unsigned reset_chirp = NO_RESET;
  int unsigned reset_pair = 0;
  int unsigned reset_index = 0;
  bit reset_due = 1'b0;

  always @(posedge clk) out_ready <= ($urandom_range(99) < ready_percent);

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      want_t w;
      if (wants.size() == 0) begin
        fail($sformatf(
             "output beat of frame %0d chirp %0d pair %0d index %0d where none is due",
             out_beat.desc.frame,
             out_beat.desc.chirp,
             out_beat.pair,
             out_beat.index
             ));
      end else begin
        w = wants.pop_front();
        beats_checked++;
        outs_left[w.frame]--;
        if (out_beat.desc.frame != w.frame[FRAME_W-1:0] || out_beat.desc.chirp != w.chirp[CHIRP_W-1:0]
            || out_beat.pair != w.pair[PAIR_W-1:0] || out_beat.index != w.index[RANGE_W-1:0]
            || out_beat.last != w.last[0]) begin
          frame_fail(w.frame, $sformatf(
                     "beat frame %0d chirp %0d pair %0d index %0d last %0b, expected %0d %0d %0d %0d %0d",
                     out_beat.desc.frame,
                     out_beat.desc.chirp,
                     out_beat.pair,
                     out_beat.index,
                     out_beat.last,
                     w.frame,
                     w.chirp,
                     w.pair,
                     w.index,
                     w.last
                     ));
        end else if (out_beat.sample[0].i != 16'(w.sample[0]) || out_beat.sample[0].q != 16'(w.sample[1])
                     || out_beat.sample[1].i != 16'(w.sample[2]) || out_beat.sample[1].q != 16'(w.sample[3]))
        begin
          frame_fail(w.frame, $sformatf(
                     "frame %0d chirp %0d pair %0d index %0d: (%0d, %0d) (%0d, %0d), expected (%0d, %0d) (%0d, %0d)",
                     w.frame,
                     w.chirp,
                     w.pair,
                     w.index,
                     int'(out_beat.sample[0].i),
                     int'(out_beat.sample[0].q),
                     int'(out_beat.sample[1].i),
                     int'(out_beat.sample[1].q),
                     w.sample[0],
                     w.sample[1],
                     w.sample[2],
                     w.sample[3]
                     ));
        end
        if (out_beat.last && out_beat.desc.err.range_overflow != w.overflow[0]) begin
          frame_fail(w.frame, $sformatf(
                     "frame %0d chirp %0d range_overflow %0b expected %0b",
                     w.frame,
                     w.chirp,
                     out_beat.desc.err.range_overflow,
                     w.overflow[0]
                     ));
        end
        if (w.frame == reset_frame && w.chirp == reset_chirp && w.pair == reset_pair && w.index == reset_index)
          reset_due = 1'b1;
      end
    end
  end

  // COUNT CHECK
  // The count of a frame is due once every beat of its last chirp has left the unit.
  always @(posedge clk) begin
    if (rst_n && count_valid === 1'b1) begin
      want_t w;
      if (counts.size() == 0) begin
        fail($sformatf("count of frame %0d where none is due", count.frame));
      end else begin
        w = counts.pop_front();
        counts_checked++;
        if (outs_left[w.frame] != 0) begin
          frame_fail(w.frame, $sformatf(
                     "count of frame %0d given with %0d of its beats still due",
                     w.frame,
                     outs_left[w.frame]
                     ));
        end
        if (count.frame != w.frame[FRAME_W-1:0] || count.slot != w.slot[0] || count.runs != w.runs[31:0]
            || count.zeroed != w.zeroed[31:0]) begin
          frame_fail(w.frame, $sformatf(
                     "count frame %0d slot %0d runs %0d zeroed %0d, expected frame %0d slot %0d runs %0d zeroed %0d",
                     count.frame,
                     count.slot,
                     count.runs,
                     count.zeroed,
                     w.frame,
                     w.slot,
                     w.runs,
                     w.zeroed
                     ));
        end
      end
    end
  end

  // No beat and no count leave the unit in reset
  bit started = 1'b0;
  always @(posedge clk) begin
    if (started && !rst_n && (out_valid || count_valid === 1'b1)) fail("output in reset");
  end

  // INPUT DRIVER
  logic fired_q;
  always @(posedge clk) fired_q <= in_valid && in_ready;

  int resets = 0;
  bit last_on_slot_valid[2];
  int unsigned last_on_slot[2];

  task automatic set_context(frame_t f);
    frame_ctx_t c;
    c                       = '0;
    c.frame                 = f.number[FRAME_W-1:0];
    c.prof.n_log2           = f.n_log2[NLOG2_W-1:0];
    c.prof.rwin_bank        = f.bank[0];
    c.prof.repair_en        = f.enable[0];
    c.prof.repair_thresh    = f.thresh[7:0];
    c.prof.repair_taper     = f.taper[5:0];
    c.prof.repair_max_burst = f.max_burst[9:0];
    ctx[f.slot]             = c;
  endtask

  task automatic reset_unit(int unsigned number);
    in_valid = 1'b0;
    rst_n    = 1'b0;
    repeat (3) @(negedge clk);
    for (int j = wants.size() - 1; j >= 0; j--) begin
      if (wants[j].frame == number) wants.delete(j);
    end
    for (int j = counts.size() - 1; j >= 0; j--) begin
      if (counts[j].frame == number) counts.delete(j);
    end
    outs_left[number] = 0;
    reset_due = 1'b0;
    resets++;
    rst_n = 1'b1;  // the next frame is offered in the first cycle out of reset
  endtask

  task automatic drive();
    foreach (frames[i]) begin
      frame_t f;
      bit cut;
      f = frames[i];

      // A slot's context changes only after the last beat of its previous frame
      while (last_on_slot_valid[f.slot] && outs_left[last_on_slot[f.slot]] != 0) @(negedge clk);

      // A reset cuts only its own frame, and the counts before it have had time to come
      if (f.reset_chirp != NO_RESET) begin
        while (wants.size() != 0 && wants[0].frame != f.number) @(negedge clk);
        repeat (1000) @(negedge clk);
      end
      last_on_slot[f.slot]       = f.number;
      last_on_slot_valid[f.slot] = 1'b1;
      set_context(f);
      ready_percent = f.ready_percent;
      reset_frame   = f.number;
      reset_chirp   = f.reset_chirp;
      reset_pair    = f.reset_pair;
      reset_index   = f.reset_index;
      cut           = 1'b0;

      for (int k = 0; k < f.beat_count && !cut; k++) begin
        while ($urandom_range(
            99
        ) < f.gap_percent && !reset_due) begin
          in_valid = 1'b0;
          @(negedge clk);
        end
        if (!reset_due) begin
          in_beat  = beats[f.first_beat+k];
          in_valid = 1'b1;
          do @(negedge clk); while (!fired_q && !reset_due);
        end
        if (reset_due) begin
          cut = 1'b1;
          reset_unit(f.number);
        end
      end
      in_valid = 1'b0;

      // the unit may hold the whole frame before the chosen beat leaves
      if (f.reset_chirp != NO_RESET && !cut) begin
        while (!reset_due) @(negedge clk);
        reset_unit(f.number);
      end
    end
  endtask

  // MAIN
  string dir;
  initial begin
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    process::self().srandom(32'd23);
    in_beat  = '0;
    in_valid = 1'b0;
    ctx      = '0;
    load(dir);
    repeat (3) @(posedge clk);
    started = 1'b1;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    drive();
    while (wants.size() != 0) @(negedge clk);
    repeat (200) @(negedge clk);

    $display("%0d frames, %0d beats and %0d frame counts checked, %0d resets", frames.size(),
             beats_checked, counts_checked, resets);
    foreach (counts[i])
    frame_fail(counts[i].frame, $sformatf("count of frame %0d never given", counts[i].frame));
    foreach (frame_errors[frame]) $display("frame %0d: %0d errors", frame, frame_errors[frame]);
    if (resets != 1) fail("the reset in mid-burst was not reached");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
