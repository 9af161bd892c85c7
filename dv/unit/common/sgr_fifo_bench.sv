// Random traffic for one FIFO instance, checked against a queue.
module sgr_fifo_bench #(
  parameter int unsigned WIDTH  = 8,
  parameter int unsigned DEPTH  = 4,
  parameter int unsigned CYCLES = 4000,
  parameter int unsigned PHASE  = 500
) (
  input  logic clk_i,
  output logic done_o
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic               rst_n;
  logic               in_valid;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data;
  logic               out_valid;
  logic               out_ready;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  sgr_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (in_valid),
    .in_ready_o (in_ready),
    .in_data_i  (in_data),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready),
    .out_data_o (out_data),
    .count_o    (count)
  );

  // MODEL AND MONITOR
  logic [WIDTH-1:0] model[$];
  logic accepted;
  int unsigned pushes;
  int unsigned pops;
  int unsigned full_cycles;
  int unsigned phase_pops;

  always @(posedge clk_i) begin
    accepted <= 1'b0;
    if (rst_n) begin
      if (count != COUNT_W'(model.size())) begin
        $fatal(1, "%m: count %0d, model holds %0d", count, model.size());
      end
      if (in_ready != (model.size() < DEPTH)) begin
        $fatal(1, "%m: in_ready %0b with %0d entries", in_ready, model.size());
      end
      if (out_valid && model.size() == 0) begin
        $fatal(1, "%m: out_valid on an empty FIFO");
      end
      if (model.size() == DEPTH) begin
        full_cycles++;
      end
      if (out_valid && out_ready) begin
        if (out_data != model[0]) begin
          $fatal(1, "%m: popped %h, expected %h", out_data, model[0]);
        end
        void'(model.pop_front());
        pops++;
        phase_pops++;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        accepted <= 1'b1;
        pushes++;
      end
    end
  end

  // A single-entry FIFO cannot take and give in one cycle, so it streams at
  // half rate.
  localparam int unsigned MIN_STREAM_POPS_DEEP = PHASE - 16;
  localparam int unsigned MIN_STREAM_POPS_SINGLE = PHASE / 2 - 8;
  int unsigned min_stream_pops = (DEPTH > 1) ? MIN_STREAM_POPS_DEEP : MIN_STREAM_POPS_SINGLE;

  // DRIVER
  // Each phase sets the chance of in_valid and out_ready in percent. Phase 0
  // streams both ways and checks one transfer per cycle.
  int unsigned valid_pct[4] = '{100, 90, 30, 50};
  int unsigned ready_pct[4] = '{100, 30, 90, 50};

  task automatic drive(int unsigned phase);
    if (!in_valid || accepted) begin
      in_valid = ($urandom_range(99) < valid_pct[phase]);
      in_data  = WIDTH'({$urandom, $urandom, $urandom});
    end
    out_ready = ($urandom_range(99) < ready_pct[phase]);
  endtask

  initial begin
    done_o = 1'b0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);

      // Reset in mid-traffic, then expect an empty FIFO
      if (cycle == CYCLES / 2 + 7) begin
        rst_n = 1'b0;
        in_valid = 1'b0;
        @(negedge clk_i);
        model.delete();
        @(negedge clk_i);
        rst_n = 1'b1;
        if (count != '0 || out_valid || !in_ready) begin
          $fatal(1, "%m: not empty after reset");
        end
      end

      if (cycle % PHASE == 0) begin
        if ((cycle / PHASE) % 4 == 1 && phase_pops < min_stream_pops) begin
          $fatal(1, "%m: %0d pops in a streaming phase of %0d cycles", phase_pops, PHASE);
        end
        phase_pops = 0;
      end
      drive((cycle / PHASE) % 4);
    end

    // DRAIN
    @(negedge clk_i);
    in_valid  = 1'b0;
    out_ready = 1'b1;
    repeat (4 * DEPTH + 8) @(negedge clk_i);
    if (model.size() != 0 || count != '0) begin
      $fatal(1, "%m: %0d entries left after draining", model.size());
    end
    if (full_cycles == 0) begin
      $fatal(1, "%m: the FIFO never filled");
    end
    $display("%m: %0d pushes, %0d pops, %0d cycles full", pushes, pops, full_cycles);
    done_o = 1'b1;
  end

endmodule
