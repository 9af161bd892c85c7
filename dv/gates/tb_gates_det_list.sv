`timescale 1ns / 1ps

module tb_gates_det_list;
  import sgr_pkg::*;

  localparam int unsigned BEAT_W = $bits(det_beat_t);
  localparam int unsigned MODEL_DEPTH = 8192;  // model FIFO, above LIST_DEPTH plus tokens
  localparam int unsigned RESET_CYCLES = 10;
  localparam int unsigned IDLE_CYCLES = 300;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic in_valid = 1'b0;
  logic in_ready;
  det_beat_t in_beat = '0;
  logic out_valid;
  logic out_ready = 1'b0;
  det_beat_t out_beat;

  sgr_det_list u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .in_valid_i (in_valid),
    .in_ready_o (in_ready),
    .in_i       (in_beat),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready),
    .out_o      (out_beat)
  );

  always #1 clk = !clk;

  int unsigned cycle = 0;
  int unsigned errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // RANDOM NUMBERS
  // A xorshift of our own gives the same stimulus in Verilator and Icarus.
  logic [31:0] seed = 32'h2545_f491;

  function automatic logic [31:0] next_random();
    seed = seed ^ (seed << 13);
    seed = seed ^ (seed >> 17);
    seed = seed ^ (seed << 5);
    return seed;
  endfunction

  function automatic bit chance(int unsigned percent);
    return (next_random() % 100) < percent;
  endfunction

  // MODEL
  // The first LIST_DEPTH detections of a frame are kept and the others counted
  // into the END token. START and END tokens are always kept.
  logic [BEAT_W-1:0] expected[MODEL_DEPTH];
  int unsigned head = 0;
  int unsigned count = 0;
  int unsigned kept = 0;
  int unsigned dropped = 0;
  int unsigned in_count = 0;
  int unsigned out_count = 0;
  int unsigned overflow_frames = 0;

  task automatic model_take(input det_beat_t beat);
    det_beat_t stored;
    bit keep;
    stored = beat;
    stored.dropped = '0;
    stored.overflow = 1'b0;
    keep = 1'b1;
    case (beat.kind)
      TOKEN_START: begin
        kept = 0;
        dropped = 0;
      end
      TOKEN_ENTRY: begin
        if (kept < LIST_DEPTH) begin
          kept++;
        end else begin
          keep = 1'b0;
          if (dropped < 16'hFFFF) dropped++;
        end
      end
      default: begin
        stored.dropped  = 16'(dropped);
        stored.overflow = (dropped != 0);
        if (dropped != 0) overflow_frames++;
      end
    endcase
    if (keep) begin
      if (count == MODEL_DEPTH) fail("model FIFO full");
      else expected[(head+count)%MODEL_DEPTH] = stored;
      count++;
    end
  endtask

  task automatic model_reset();
    head = 0;
    count = 0;
    kept = 0;
    dropped = 0;
  endtask

  // CHECKS
  // Outputs are sampled a quarter cycle before the rising edge, where the
  // inputs driven on the falling edge and the cell outputs have settled. A
  // sample on the edge itself would race the flop models in Icarus.
  event sampled;

  always @(negedge clk) begin
    #0.75;
    if ($isunknown(in_ready) || $isunknown(out_valid)) begin
      fail($sformatf("unknown handshake output, in_ready %b out_valid %b", in_ready, out_valid));
    end else if (!rst_n && (in_ready || out_valid)) begin
      fail("handshake output high in reset");
    end else if (rst_n) begin
      if (in_valid && in_ready) begin
        model_take(in_beat);
        in_count++;
      end
      if (out_valid && out_ready) begin
        out_count++;
        if (count == 0) begin
          fail("beat with none expected");
        end else begin
          if (out_beat !== det_beat_t'(expected[head])) begin
            fail($sformatf("beat %0d is %h, %h expected", out_count, out_beat, expected[head]));
          end
          head = (head + 1) % MODEL_DEPTH;
          count--;
        end
      end
    end
    ->sampled;
  end

  // STIMULUS
  int unsigned in_percent = 100;
  int unsigned ready_percent = 100;
  logic [FRAME_W-1:0] frame = '0;

  always @(negedge clk) out_ready <= chance(ready_percent);

  function automatic det_beat_t make_beat(token_e kind);
    det_beat_t beat;
    beat = det_beat_t'({next_random(), next_random(), next_random(), next_random()});
    beat.kind = kind;
    beat.frame = frame;
    beat.slot = frame[0];
    return beat;
  endfunction

  task automatic send(input det_beat_t beat);
    bit taken;
    while (next_random() % 100 >= in_percent) begin
      in_valid = 1'b0;
      @(negedge clk);
    end
    in_beat  = beat;
    in_valid = 1'b1;
    do begin
      @(sampled);
      taken = in_ready;
      @(negedge clk);
    end while (!taken);
    in_valid = 1'b0;
  endtask

  task automatic send_frame(input int unsigned entries);
    send(make_beat(TOKEN_START));
    for (int unsigned i = 0; i < entries; i++) send(make_beat(TOKEN_ENTRY));
    send(make_beat(TOKEN_END));
    frame++;
  endtask

  task automatic drain();
    ready_percent = 100;
    for (int unsigned i = 0; i < 4 * LIST_DEPTH && count != 0; i++) @(negedge clk);
    repeat (8) @(negedge clk);
    if (count != 0) fail($sformatf("%0d beats never left", count));
  endtask

  task automatic reset(input int unsigned cycles);
    rst_n = 1'b0;
    in_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
  endtask

  int unsigned frames;
  int unsigned entries;

  // Reset falls at time 0, so the asynchronous reset sees an edge.
  initial begin
    rst_n = 1'b0;
    if (!$value$plusargs("frames=%d", frames)) frames = 40;
    frame = FRAME_W'(next_random());

    // Reset from the power-up state, then idle
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    repeat (IDLE_CYCLES) @(negedge clk);

    // Random frames, a few of them past LIST_DEPTH
    for (int unsigned f = 0; f < frames; f++) begin
      in_percent = 50 + next_random() % 51;
      ready_percent = (f % 4 == 3) ? 100 : 20 + next_random() % 81;
      entries = next_random() % 64;
      if (f % 8 == 5) entries = LIST_DEPTH - 2 + next_random() % 300;
      send_frame(entries);
      if (f == frames / 2) begin
        drain();
        send(make_beat(TOKEN_START));
        repeat (5) send(make_beat(TOKEN_ENTRY));
        reset(3);
      end
    end
    drain();

    $display("%0d beats in, %0d out, %0d frames with drops", in_count, out_count, overflow_frames);
    if (overflow_frames == 0) fail("no frame overflowed");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
