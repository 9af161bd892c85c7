module tb_axi_mem;
  import sgr_pkg::*;

  localparam int unsigned NUM_BURSTS = 240;
  localparam int unsigned REGION = 512;  // bytes owned by each test burst
  localparam addr_t BASE = 40'h12_3400_0000;
  localparam int unsigned WATCHDOG = 200_000;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    addr_t               addr;
    int unsigned         beats;
  } request_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // BUS
  logic  [  AXI_ID_W-1:0] awid;
  logic  [AXI_ADDR_W-1:0] awaddr;
  logic  [ AXI_LEN_W-1:0] awlen;
  logic  [           2:0] awsize;
  logic  [           1:0] awburst;
  logic                   awvalid = 1'b0;
  logic                   awready;
  beat_t                  wdata;
  strb_t                  wstrb;
  logic                   wlast;
  logic                   wvalid = 1'b0;
  logic                   wready;
  logic  [  AXI_ID_W-1:0] bid;
  logic  [           1:0] bresp;
  logic                   bvalid;
  logic                   bready = 1'b0;
  logic  [  AXI_ID_W-1:0] arid;
  logic  [AXI_ADDR_W-1:0] araddr;
  logic  [ AXI_LEN_W-1:0] arlen;
  logic  [           2:0] arsize;
  logic  [           1:0] arburst;
  logic                   arvalid = 1'b0;
  logic                   arready;
  logic  [  AXI_ID_W-1:0] rid;
  beat_t                  rdata;
  logic  [           1:0] rresp;
  logic                   rlast;
  logic                   rvalid;
  logic                   rready = 1'b0;

  sgr_axi_mem_model #(
    .READ_LATENCY   (54),
    .WRITE_LATENCY  (20),
    .STALL_PERCENT  (10),
    .SEED           (7),
    .REORDER        (1'b1),
    .INTERLEAVE     (1'b1),
    .MAX_OUTSTANDING(32)
  ) u_mem (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .s_axi_awid_i   (awid),
    .s_axi_awaddr_i (awaddr),
    .s_axi_awlen_i  (awlen),
    .s_axi_awsize_i (awsize),
    .s_axi_awburst_i(awburst),
    .s_axi_awcache_i(4'b0011),
    .s_axi_awprot_i (3'b000),
    .s_axi_awvalid_i(awvalid),
    .s_axi_awready_o(awready),
    .s_axi_wdata_i  (wdata),
    .s_axi_wstrb_i  (wstrb),
    .s_axi_wlast_i  (wlast),
    .s_axi_wvalid_i (wvalid),
    .s_axi_wready_o (wready),
    .s_axi_bid_o    (bid),
    .s_axi_bresp_o  (bresp),
    .s_axi_bvalid_o (bvalid),
    .s_axi_bready_i (bready),
    .s_axi_arid_i   (arid),
    .s_axi_araddr_i (araddr),
    .s_axi_arlen_i  (arlen),
    .s_axi_arsize_i (arsize),
    .s_axi_arburst_i(arburst),
    .s_axi_arcache_i(4'b0011),
    .s_axi_arprot_i (3'b000),
    .s_axi_arvalid_i(arvalid),
    .s_axi_arready_o(arready),
    .s_axi_rid_o    (rid),
    .s_axi_rdata_o  (rdata),
    .s_axi_rresp_o  (rresp),
    .s_axi_rlast_o  (rlast),
    .s_axi_rvalid_o (rvalid),
    .s_axi_rready_i (rready)
  );

  // SCOREBOARD
  beat_t                      shadow              [addr_t];
  request_t                   writes              [     $];
  request_t                   reads               [     $];  // in flight, oldest first
  request_t                   issue               [     $];
  request_t                   per_id              [    32]                             [$];
  logic        [         1:0] expect_b            [    32]                             [$];
  int unsigned                errors = 0;
  int unsigned                b_seen = 0;
  int unsigned                r_bursts_seen = 0;
  int unsigned                r_beats_seen = 0;
  int unsigned                interleaved = 0;
  int unsigned                reordered = 0;
  int unsigned                b_reordered = 0;
  logic        [AXI_ID_W-1:0] b_order             [     $];  // AWIDs in issue order
  int unsigned                r_position          [    32];
  logic        [AXI_ID_W-1:0] last_rid;
  bit                         r_mid_burst = 1'b0;
  int unsigned                cycle = 0;
  int unsigned                rng = 32'h1234_5677;

  function automatic int unsigned random_below(int unsigned bound);
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng % bound;
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("%0t ERROR %s", $time, message);
  endfunction

  function automatic beat_t pattern(addr_t addr, int unsigned salt);
    beat_t beat;
    for (int k = 0; k < 8; k++) beat[32*k+:32] = 32'(addr) ^ (salt * 32'h9e37_79b9) ^ (k << 24);
    return beat;
  endfunction

  // WATCHDOG
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("reads seen %0d, beats %0d, model reads outstanding %0d, writes outstanding %0d",
               r_bursts_seen, r_beats_seen, u_mem.reads_outstanding(), u_mem.writes_outstanding());
      $fatal(1, "TEST FAILED watchdog after %0d cycles", cycle);
    end
  end

  // DRIVERS
  // Drivers change inputs on the falling edge and test ready there, because ready only moves on the
  // rising edge. This keeps them clear of the order in which processes wake on the rising edge.
  task automatic send_aw(request_t request);
    @(negedge clk);
    awid = request.id;
    awaddr = request.addr;
    awlen = AXI_LEN_W'(request.beats - 1);
    awsize = 3'd5;
    awburst = 2'b01;
    awvalid = 1'b1;
    while (!awready) @(negedge clk);
    @(posedge clk);
    @(negedge clk);
    awvalid = 1'b0;
  endtask

  task automatic send_w(request_t request, int unsigned salt, bit bad_last);
    for (int unsigned beat = 0; beat < request.beats; beat++) begin
      @(negedge clk);
      wdata  = pattern(request.addr + addr_t'(32 * beat), salt);
      wstrb  = '1;
      wlast  = (beat == request.beats - 1) ^ bad_last;
      wvalid = 1'b1;
      while (!wready) @(negedge clk);
      @(posedge clk);
      if (random_below(4) == 0) begin
        @(negedge clk);
        wvalid = 1'b0;
      end
    end
    @(negedge clk);
    wvalid = 1'b0;
  endtask

  task automatic send_ar(request_t request);
    @(negedge clk);
    arid = request.id;
    araddr = request.addr;
    arlen = AXI_LEN_W'(request.beats - 1);
    arsize = 3'd5;
    arburst = 2'b01;
    arvalid = 1'b1;
    while (!arready) @(negedge clk);
    @(posedge clk);
    @(negedge clk);
    arvalid = 1'b0;
  endtask

  task automatic send_all_aw();
    foreach (writes[n]) begin
      request_t request = writes[n];
      bit hit = request.addr < BASE + 40'h4400 && request.addr + addr_t'(32 * request.beats) > BASE + 40'h4000;
      expect_b[request.id].push_back(hit ? 2'b10 : 2'b00);
      if (random_below(3) == 0) repeat (random_below(20)) @(posedge clk);
      send_aw(request);
      b_order.push_back(request.id);
    end
  endtask

  task automatic send_all_w();
    foreach (writes[n]) begin
      request_t request = writes[n];
      if (random_below(3) == 0) repeat (random_below(20)) @(posedge clk);
      send_w(request, n, 1'b0);
      for (int unsigned beat = 0; beat < request.beats; beat++) begin
        addr_t addr = request.addr + addr_t'(32 * beat);
        if (!(addr >= BASE + 40'h4000 && addr < BASE + 40'h4400)) shadow[addr] = pattern(addr, n);
      end
    end
  endtask

  // RESPONSE MONITORS
  always @(posedge clk) begin
    bready <= random_below(10) != 0;
    rready <= random_below(10) != 0;
    if (bvalid && bready) begin
      if (expect_b[bid].size() == 0) fail($sformatf("B with ID %0d not expected", bid));
      else begin
        automatic logic [1:0] expected = expect_b[bid].pop_front();
        if (bresp !== expected)
          fail($sformatf("BRESP %0d on ID %0d, expected %0d", bresp, bid, expected));
      end
      if (b_order.size() > 0 && b_order[0] != bid) b_reordered++;
      foreach (b_order[k]) begin
        if (b_order[k] == bid) begin
          b_order.delete(k);
          break;
        end
      end
      b_seen++;
    end
    if (rvalid && rready) begin
      if (per_id[rid].size() == 0) fail($sformatf("R with ID %0d not expected", rid));
      else begin
        automatic request_t request = per_id[rid][0];
        automatic addr_t addr = request.addr + addr_t'(32 * r_position[rid]);
        automatic beat_t expected = shadow.exists(addr) ? shadow[addr] : '0;
        automatic
        logic [1:0]
        expected_resp = (addr >= BASE + 40'h8000 && addr < BASE + 40'h8400) ? 2'b11 : 2'b00;
        if (rdata !== expected) fail($sformatf("RDATA at %h (ID %0d) mismatch", addr, rid));
        if (rresp !== expected_resp) fail($sformatf("RRESP %0d at %h", rresp, addr));
        if (rlast !== (r_position[rid] + 1 == request.beats)) begin
          fail($sformatf("RLAST %0d on beat %0d of %0d", rlast, r_position[rid], request.beats));
        end
        if (r_mid_burst && rid != last_rid) interleaved++;
        r_position[rid]++;
        if (r_position[rid] == request.beats) begin
          void'(per_id[rid].pop_front());
          r_position[rid] = 0;
          r_bursts_seen++;
          if (reads.size() > 0 && reads[0].addr != request.addr) reordered++;
          foreach (reads[k]) begin
            if (reads[k].addr == request.addr && reads[k].id == request.id) begin
              reads.delete(k);
              break;
            end
          end
        end
        r_mid_burst = r_position[rid] != 0;
        last_rid = rid;
      end
      r_beats_seen++;
    end
  end

  // STIMULUS
  initial begin
    request_t pending_w[$];
    for (int k = 0; k < 32; k++) r_position[k] = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Random writes, W sometimes ahead of AW
    for (int n = 0; n < NUM_BURSTS; n++) begin
      automatic request_t request;
      automatic int unsigned offset = 32 * random_below(REGION / 32);
      request.id = AXI_ID_W'(random_below(8));
      request.addr = BASE + addr_t'(n * REGION + offset);
      request.beats = 1 + random_below(16);
      if (offset + 32 * request.beats > REGION) request.beats = (REGION - offset) / 32;
      writes.push_back(request);
    end
    u_mem.inject_error(BASE + 40'h4000, BASE + 40'h43ff, 2'b10, 1'b0, 1'b1);
    u_mem.inject_error(BASE + 40'h8000, BASE + 40'h83ff, 2'b11, 1'b1, 1'b0);
    fork
      send_all_aw();
      send_all_w();
    join
    wait (b_seen == NUM_BURSTS);
    $display("writes done at cycle %0d, most outstanding %0d, responses reordered %0d", cycle,
             u_mem.max_writes_outstanding, b_reordered);
    if (b_reordered == 0) fail("no reordered write responses seen");

    // Backdoor agrees with the shadow
    foreach (shadow[addr]) begin
      if (u_mem.peek_beat(addr[AXI_ADDR_W-1:5]) !== shadow[addr])
        fail($sformatf("backdoor at %h", addr));
    end

    // Random reads, one burst in flight per ID at a time
    for (int n = 0; n < NUM_BURSTS; n++) begin
      automatic request_t request = writes[random_below(NUM_BURSTS)];
      request.id = AXI_ID_W'(random_below(32));
      request.beats = 1 + random_below(request.beats);
      reads.push_back(request);
    end
    issue = reads;
    foreach (issue[n]) begin
      automatic request_t request = issue[n];
      per_id[request.id].push_back(request);
      send_ar(request);
      if (random_below(8) == 0) repeat (random_below(10)) @(posedge clk);
    end
    wait (r_bursts_seen == NUM_BURSTS);
    $display("reads done at cycle %0d, most outstanding %0d, interleaved %0d, reordered %0d",
             cycle, u_mem.max_reads_outstanding, interleaved, reordered);
    if (interleaved == 0) fail("no interleaved read beats seen");
    if (reordered == 0) fail("no reordered read bursts seen");
    if (u_mem.max_reads_outstanding < 8) fail("fewer than 8 reads were outstanding at once");

    // Counters
    begin
      int unsigned total = 0;
      for (int k = 0; k < 32; k++) total += u_mem.read_beats[k];
      if (total != r_beats_seen)
        fail($sformatf("read beat counters %0d, seen %0d", total, r_beats_seen));
    end

    // Backdoor words and dump
    u_mem.fill(40'h100, 64, 32'hcafe_f00d);
    u_mem.write_word(40'h104, 32'h0403_0201);
    u_mem.write_byte(40'h108, 8'h5a);
    if (u_mem.read_word(40'h104) !== 32'h0403_0201) fail("read_word after write_word");
    if (u_mem.read_word(40'h108) !== 32'hcafe_f05a) fail("read_word after write_byte");
    if (u_mem.read_byte(40'h105) !== 8'h02) fail("read_byte");
    u_mem.dump(40'h100, 64, "axi_mem_dump.hex");
    begin
      int fd;
      string line;
      fd = $fopen("axi_mem_dump.hex", "r");
      void'($fgets(line, fd));
      $fclose(fd);
      if (line.substr(0, 23) != "0df0feca010203045af0feca") fail($sformatf("dump line %s", line));
    end

    // Protocol checks, counted instead of fatal
    u_mem.set_fatal(1'b0);
    begin
      request_t request;
      int unsigned errors_before;
      errors_before = u_mem.protocol_errors;
      request.id = 3;
      request.addr = BASE + 40'hfc0;
      request.beats = 4;
      per_id[request.id].push_back(request);
      send_ar(request);
      if (u_mem.protocol_errors != errors_before + 1) fail("4 KiB crossing not flagged");
      errors_before = u_mem.protocol_errors;
      request.addr  = BASE + 40'h2_0000;
      expect_b[request.id].push_back(2'b00);
      send_aw(request);
      send_w(request, 0, 1'b1);
      for (int unsigned beat = 0; beat < request.beats; beat++) begin
        shadow[request.addr+addr_t'(32*beat)] = pattern(request.addr + addr_t'(32 * beat), 0);
      end
      wait (b_seen == NUM_BURSTS + 1);
      if (u_mem.protocol_errors < errors_before + 1) fail("WLAST error not flagged");
      errors_before = u_mem.protocol_errors;
      u_mem.set_unique_read_ids(1'b1);
      request.id = 9;
      per_id[request.id].push_back(request);
      per_id[request.id].push_back(request);
      send_ar(request);
      send_ar(request);
      if (u_mem.protocol_errors != errors_before + 1) fail("duplicate ARID not flagged");
      errors_before = u_mem.protocol_errors;

      // Drop ARVALID in a cycle where ARREADY is low
      u_mem.set_unique_read_ids(1'b0);
      request.id = 10;
      forever begin
        request.id++;
        @(negedge clk);
        arid = request.id;
        araddr = request.addr;
        arlen = 0;
        arvalid = 1'b1;
        if (!arready) break;
        per_id[request.id].push_back(request);
        per_id[request.id][$].beats = 1;
      end
      @(posedge clk);
      @(negedge clk);
      arvalid = 1'b0;
      @(posedge clk);
      @(negedge clk);
      if (u_mem.protocol_errors != errors_before + 1) fail("dropped ARVALID not flagged");
    end
    repeat (400) @(posedge clk);

    // Reset of the memory alone keeps its contents
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    if (u_mem.read_word(40'h104) !== 32'h0403_0201) fail("contents lost in reset");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED %0d errors", errors);
    $finish;
  end

endmodule
