module tb_mem_port;
  import sgr_pkg::*;

  localparam int unsigned NUM_CLIENTS = NUM_WR_CLIENTS + NUM_RD_CLIENTS;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned REGION_BYTES = 64 * 1024;
  localparam addr_t WRITE_BASE = 40'h20_0000_0000;  // write client c owns WRITE_BASE + c * REGION_BYTES
  localparam addr_t READ_BASE = 40'h30_0000_0000;  // read client c owns READ_BASE + c * REGION_BYTES
  localparam addr_t WRITE_FAULT_PAGE = 40'h3000;  // SLVERR on this page of every write region
  localparam addr_t READ_FAULT_PAGE = 40'h5000;  // DECERR on this page of every read region
  localparam int unsigned DEST_SPACE = 4096;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef logic [AXI_ADDR_W-6:0] beat_addr_t;

  typedef struct {
    addr_t       addr;
    int unsigned len;
    logic        err;      // a piece meets a fault page
    beat_t       data[$];
    strb_t       strb[$];
  } write_t;

  typedef struct {
    int unsigned     client;
    addr_t           addr;
    int unsigned     len;
    bit              first;     // first piece of its request
    longint unsigned accepted;  // cycle of the request handshake
  } piece_t;

  typedef struct {
    bit    valid;
    beat_t data;
    logic  err;
  } expect_t;

  // TEST CONTROLS
  string mode;
  int unsigned requests;
  int unsigned seed;
  int unsigned watchdog;
  bit gate_aw_on_w;
  bit reads_on;
  bit writes_on;
  int unsigned cross_percent;
  int unsigned gap_percent;
  int unsigned failures;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT SIGNALS
  logic [NUM_WR_CLIENTS-1:0] wr_req_valid;
  logic [NUM_WR_CLIENTS-1:0] wr_req_ready;
  wr_req_t [NUM_WR_CLIENTS-1:0] wr_req;
  beat_t [NUM_WR_CLIENTS-1:0] wr_data;
  strb_t [NUM_WR_CLIENTS-1:0] wr_strb;
  logic [NUM_WR_CLIENTS-1:0] wr_data_pop;
  logic [NUM_WR_CLIENTS-1:0] wr_done;
  logic [NUM_WR_CLIENTS-1:0] wr_err;
  logic [NUM_RD_CLIENTS-1:0] rd_req_valid;
  logic [NUM_RD_CLIENTS-1:0] rd_req_ready;
  rd_req_t [NUM_RD_CLIENTS-1:0] rd_req;
  logic [NUM_RD_CLIENTS-1:0] rd_resp_valid;
  rd_resp_t rd_resp;
  logic err_valid;
  logic err_write;
  logic [CLIENT_W-1:0] err_client;  // block-wide, reads after the write clients
  logic [1:0] err_resp;
  addr_t err_addr;
  logic [NUM_CLIENTS-1:0][31:0] stat_beats;
  logic [NUM_CLIENTS-1:0][31:0] stat_bursts;
  logic [NUM_CLIENTS-1:0][31:0] stat_active;
  logic idle;

  logic [AXI_ID_W-1:0] awid;
  addr_t awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  beat_t wdata;
  strb_t wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  addr_t araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] rid;
  beat_t rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  // The slave may hold AWREADY until W of the same burst shows up, which AXI allows.
  logic aw_gate;
  logic aw_gate_q;
  logic mem_awvalid;
  logic mem_awready;

  assign aw_gate = !gate_aw_on_w || aw_gate_q || wvalid;
  assign mem_awvalid = awvalid && aw_gate;
  assign awready = mem_awready && aw_gate;

  sgr_mem_port u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req),
      .wr_data_i      (wr_data),
      .wr_strb_i      (wr_strb),
      .wr_data_pop_o  (wr_data_pop),
      .wr_done_o      (wr_done),
      .wr_err_o       (wr_err),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_resp_valid_o(rd_resp_valid),
      .rd_resp_o      (rd_resp),
      .err_valid_o    (err_valid),
      .err_write_o    (err_write),
      .err_client_o   (err_client),
      .err_resp_o     (err_resp),
      .err_addr_o     (err_addr),
      .stat_beats_o   (stat_beats),
      .stat_bursts_o  (stat_bursts),
      .stat_active_o  (stat_active),
      .idle_o         (idle),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o (arprot),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready)
  );

  sgr_axi_mem_model #(
      .READ_LATENCY   (54),
      .WRITE_LATENCY  (20),
      .STALL_PERCENT  (10),
      .SEED           (11),
      .REORDER        (1'b1),
      .INTERLEAVE     (1'b1),
      .MAX_OUTSTANDING(32),
      .UNIQUE_READ_IDS(1'b1)
  ) u_mem (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axi_awid_i   (awid),
      .s_axi_awaddr_i (awaddr),
      .s_axi_awlen_i  (awlen),
      .s_axi_awsize_i (awsize),
      .s_axi_awburst_i(awburst),
      .s_axi_awcache_i(awcache),
      .s_axi_awprot_i (awprot),
      .s_axi_awvalid_i(mem_awvalid),
      .s_axi_awready_o(mem_awready),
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
      .s_axi_arcache_i(arcache),
      .s_axi_arprot_i (arprot),
      .s_axi_arvalid_i(arvalid),
      .s_axi_arready_o(arready),
      .s_axi_rid_o    (rid),
      .s_axi_rdata_o  (rdata),
      .s_axi_rresp_o  (rresp),
      .s_axi_rlast_o  (rlast),
      .s_axi_rvalid_o (rvalid),
      .s_axi_rready_i (rready)
  );

  // TESTBENCH STATE
  int unsigned rng;
  longint unsigned cycle;
  beat_t ref_mem[beat_addr_t];
  int unsigned busy_reads[beat_addr_t];
  int unsigned busy_writes[beat_addr_t];
  bit written[beat_addr_t];  // settled write-region beats a read may use
  bit unknown[beat_addr_t];  // beats whose write was cut by a reset

  int unsigned wr_made[NUM_WR_CLIENTS];
  int unsigned rd_made[NUM_RD_CLIENTS];
  write_t wr_accepted[NUM_WR_CLIENTS][$];  // awaiting wr_done
  beat_t wr_beats[NUM_WR_CLIENTS][$];  // beats not yet popped
  strb_t wr_beat_strb[NUM_WR_CLIENTS][$];
  piece_t aw_expect[NUM_WR_CLIENTS][$];
  piece_t ar_expect[NUM_RD_CLIENTS][$];  // per client, as AR order across clients is free
  addr_t aw_issued[NUM_WR_CLIENTS][$];  // burst addresses awaiting B
  int unsigned w_owner[$];  // client of each presented AW, in W order
  int unsigned w_beats_left[$];
  int unsigned tag_client[int unsigned];
  addr_t tag_addr[int unsigned];
  int unsigned tags_out[NUM_RD_CLIENTS];
  int unsigned tags_peak[NUM_RD_CLIENTS];
  expect_t dest_expect[NUM_RD_CLIENTS][DEST_SPACE];
  int unsigned dest_next[NUM_RD_CLIENTS];
  int unsigned dest_used[NUM_RD_CLIENTS];
  int unsigned writes_out;
  int unsigned writes_peak;
  int unsigned err_expect[string];
  int unsigned err_seen[string];
  int unsigned count_beats[NUM_CLIENTS];
  int unsigned count_bursts[NUM_CLIENTS];
  int unsigned count_active[NUM_CLIENTS];
  int unsigned pending[NUM_CLIENTS];
  int unsigned split_requests;
  int unsigned priority_checks;
  int unsigned error_responses;
  int unsigned aw_held_cycles;
  int unsigned resets;
  int unsigned b_held_cycles;  // a failing B waited behind a read error
  bit aw_new;
  int ar_second;  // read client whose split request has its second piece next on AR

  // HELPERS
  function automatic int unsigned random32();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int unsigned below(int unsigned bound);
    return (bound == 0) ? 0 : random32() % bound;
  endfunction

  function automatic beat_t random_beat();
    beat_t beat;
    for (int k = 0; k < AXI_DATA_W / 32; k++) beat[32*k+:32] = random32();
    return beat;
  endfunction

  function automatic beat_t pattern_beat(addr_t addr);
    beat_t beat;
    for (int k = 0; k < AXI_DATA_W / 32; k++) beat[32*k+:32] = addr[31:0] ^ (32'h5a5a_0000 + k);
    return beat;
  endfunction

  function automatic beat_addr_t beat_of(addr_t addr);
    return addr[AXI_ADDR_W-1:5];
  endfunction

  function automatic bit in_fault_page(addr_t addr, bit is_write);
    addr_t offset;
    offset = is_write ? addr - WRITE_BASE : addr - READ_BASE;
    return offset[15:12] == (is_write ? WRITE_FAULT_PAGE[15:12] : READ_FAULT_PAGE[15:12]);
  endfunction

  // Pieces of a request cut at 4 KiB, written from the specification.
  function automatic void cut(int unsigned client, addr_t addr, int unsigned len,
                              ref piece_t out[$]);
    int unsigned beats_to_page;
    piece_t piece;
    beats_to_page = (4096 - addr[11:0]) / BEAT_BYTES;
    piece.client = client;
    piece.addr = addr;
    piece.first = 1'b1;
    piece.accepted = cycle;
    if (len + 1 <= beats_to_page) begin
      piece.len = len;
      out.push_back(piece);
    end else begin
      piece.len = beats_to_page - 1;
      out.push_back(piece);
      piece.first = 1'b0;
      piece.addr = addr + addr_t'(beats_to_page * BEAT_BYTES);
      piece.len  = len - beats_to_page;
      out.push_back(piece);
    end
  endfunction

  function automatic addr_t pick_addr(addr_t base);
    addr_t offset;
    if (mode == "errors") begin
      offset = (base >= READ_BASE) ? READ_FAULT_PAGE : WRITE_FAULT_PAGE;
      return base + offset + addr_t'(below(4096 / BEAT_BYTES - 16) * BEAT_BYTES);
    end
    if (below(100) < cross_percent) begin
      offset = addr_t'((below(REGION_BYTES / 4096) * 4096) + 4096 - (1 + below(15)) * BEAT_BYTES);
      if (offset >= REGION_BYTES - 16 * BEAT_BYTES) offset -= 4096;
    end else begin
      offset = addr_t'(below(REGION_BYTES / BEAT_BYTES - 16) * BEAT_BYTES);
    end
    return base + offset;
  endfunction

  // Requests made and not yet accepted, kept apart from the request signals because a request
  // made earlier in the same cycle is not on them yet
  bit offered[NUM_CLIENTS];
  addr_t offered_addr[NUM_CLIENTS];
  int unsigned offered_len[NUM_CLIENTS];

  function automatic bit overlaps(addr_t a, int unsigned a_len, addr_t b, int unsigned b_len);
    return a < b + addr_t'((b_len + 1) * BEAT_BYTES) && b < a + addr_t'((a_len + 1) * BEAT_BYTES);
  endfunction

  function automatic bit range_free(addr_t addr, int unsigned len, bit for_write);
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      if (offered[c] && (for_write || c < NUM_WR_CLIENTS) &&
          overlaps(addr, len, offered_addr[c], offered_len[c]))
        return 0;
    end
    for (int unsigned b = 0; b <= len; b++) begin
      beat_addr_t beat = beat_of(addr + addr_t'(b * BEAT_BYTES));
      if (busy_writes.exists(beat) && busy_writes[beat] != 0) return 0;
      if (for_write && busy_reads.exists(beat) && busy_reads[beat] != 0) return 0;
      if (!for_write && addr >= WRITE_BASE && addr < READ_BASE && !written.exists(beat)) return 0;
      if (unknown.exists(beat)) return 0;
    end
    return 1;
  endfunction

  task automatic fail(string message);
    failures++;
    $display("%0t TEST FAILED %s", $time, message);
    if (failures > 20) $fatal(1, "TEST FAILED too many errors");
  endtask

  // REQUEST GENERATION
  task automatic make_write(int unsigned c);
    addr_t addr;
    int unsigned len;
    bit ok;
    ok = 0;
    for (int attempt = 0; attempt < 4 && !ok; attempt++) begin
      len  = (mode == "write_limit") ? 0 : below(16);
      addr = pick_addr(WRITE_BASE + addr_t'(c * REGION_BYTES));
      ok   = range_free(addr, len, 1'b1);
    end
    if (!ok) return;
    offered[c] = 1'b1;
    offered_addr[c] = addr;
    offered_len[c] = len;
    wr_req_valid[c] <= 1'b1;
    wr_req[c].addr  <= addr;
    wr_req[c].len   <= BURST_LEN_W'(len);
    wr_made[c]++;
  endtask

  task automatic make_read(int unsigned c);
    addr_t addr;
    int unsigned len;
    int unsigned dest;
    bit ok;
    ok = 0;
    for (int attempt = 0; attempt < 4 && !ok; attempt++) begin
      len = below(16);
      if (below(2) == 0 && mode != "tag_limit" && mode != "errors")
        addr = pick_addr(WRITE_BASE + addr_t'(below(NUM_WR_CLIENTS) * REGION_BYTES));
      else addr = pick_addr(READ_BASE + addr_t'(c * REGION_BYTES));
      ok = range_free(addr, len, 1'b0);
    end
    if (!ok) return;
    dest = dest_next[c];
    if (dest + len >= DEST_SPACE) dest = 0;
    for (int unsigned b = 0; b <= len; b++) if (dest_expect[c][dest+b].valid) return;
    offered[NUM_WR_CLIENTS+c] = 1'b1;
    offered_addr[NUM_WR_CLIENTS+c] = addr;
    offered_len[NUM_WR_CLIENTS+c] = len;
    rd_req_valid[c] <= 1'b1;
    rd_req[c].addr <= addr;
    rd_req[c].len <= BURST_LEN_W'(len);
    rd_req[c].dest <= DEST_W'(dest);
    dest_next[c] <= dest + len + 1;
    rd_made[c]++;
  endtask

  // Accepted write: its beats enter the client buffer and its pieces the expected AW list.
  task automatic accept_write(int unsigned c);
    write_t w;
    piece_t pieces[$];
    w.addr = wr_req[c].addr;
    w.len  = wr_req[c].len;
    w.err  = 1'b0;
    for (int unsigned b = 0; b <= w.len; b++) begin
      addr_t addr = w.addr + addr_t'(b * BEAT_BYTES);
      beat_t data = random_beat();
      strb_t strb = (c == WR_PCLOUD) ? strb_t'({random32(), random32()}) : '1;
      if (in_fault_page(addr, 1'b1)) w.err = 1'b1;
      w.data.push_back(data);
      w.strb.push_back(strb);
      wr_beats[c].push_back(data);
      wr_beat_strb[c].push_back(strb);
      busy_writes[beat_of(addr)] = busy_writes.exists(beat_of(addr)) ?
          busy_writes[beat_of(addr)] + 1 : 1;
    end
    cut(c, w.addr, w.len, pieces);
    if (pieces.size() > 1) split_requests++;
    for (int h = 0; h < c; h++) if (aw_expect[h].size() != 0) priority_checks++;
    foreach (pieces[k]) aw_expect[c].push_back(pieces[k]);
    wr_accepted[c].push_back(w);
    pending[c] += w.len + 1;
  endtask

  task automatic accept_read(int unsigned c);
    piece_t pieces[$];
    addr_t addr = rd_req[c].addr;
    int unsigned len = rd_req[c].len;
    int unsigned dest = rd_req[c].dest;
    for (int unsigned b = 0; b <= len; b++) begin
      addr_t beat_addr = addr + addr_t'(b * BEAT_BYTES);
      beat_addr_t beat = beat_of(beat_addr);
      dest_expect[c][dest+b].valid = 1'b1;
      dest_expect[c][dest+b].data = ref_mem.exists(beat) ? ref_mem[beat] : '0;
      dest_expect[c][dest+b].err = in_fault_page(beat_addr, 1'b0) && beat_addr >= READ_BASE;
      busy_reads[beat] = busy_reads.exists(beat) ? busy_reads[beat] + 1 : 1;
    end
    dest_used[c] += len + 1;
    cut(NUM_WR_CLIENTS + c, addr, len, pieces);
    if (pieces.size() > 1) split_requests++;
    foreach (pieces[k]) ar_expect[c].push_back(pieces[k]);
    pending[NUM_WR_CLIENTS+c] += len + 1;
  endtask

  // Write priority, seen on AW: the port takes requests from its client registers in priority
  // order, so a request of a higher-priority client accepted no later than this one must
  // already have had its AW.
  task automatic check_write_priority(piece_t p);
    for (int h = 0; h < int'(p.client); h++) begin
      foreach (aw_expect[h][k]) begin
        if (aw_expect[h][k].first && aw_expect[h][k].accepted <= p.accepted)
          fail($sformatf("AW of write client %0d (accepted in cycle %0d) before client %0d (cycle %0d)",
                         p.client, p.accepted, h, aw_expect[h][k].accepted));
      end
    end
  endtask

  task automatic release_read_beats(addr_t addr, int unsigned len);
    for (int unsigned b = 0; b <= len; b++) busy_reads[beat_of(addr+addr_t'(b*BEAT_BYTES))]--;
  endtask

  // CLIENT AND BUS MONITOR
  int unsigned read_len[int unsigned];
  addr_t read_addr_of[int unsigned];

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // active cycles, from the values before this edge
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        if (wr_req_valid[c] || pending[c] != 0) count_active[c]++;
      end
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        if (rd_req_valid[c] || pending[NUM_WR_CLIENTS+c] != 0) count_active[NUM_WR_CLIENTS+c]++;
      end

      // AW presented, which opens its W
      if (awvalid && aw_new) begin
        w_owner.push_back(awid);
        w_beats_left.push_back(awlen + 1);
      end
      aw_new = !awvalid || awready;
      if (awvalid && awready) begin
        piece_t p;
        count_bursts[awid]++;
        if (aw_expect[awid].size() == 0) begin
          fail($sformatf("AW on ID %0d with no request", awid));
        end else begin
          p = aw_expect[awid].pop_front();
          if (p.first) check_write_priority(p);
          if (p.addr != awaddr || p.len != awlen)
            fail(
                $sformatf(
                "AW ID %0d addr %h len %0d, expected %h len %0d", awid, awaddr, awlen, p.addr, p.len
                ));
        end
        aw_issued[awid].push_back(awaddr);
        writes_out++;
        if (writes_out > writes_peak) writes_peak = writes_out;
        if (writes_out > MAX_WRITES) fail("more than 16 writes outstanding");
      end
      if (gate_aw_on_w) aw_gate_q <= awvalid && !awready && aw_gate;
      if (awvalid && !aw_gate) aw_held_cycles++;
      if (bvalid && !bready) b_held_cycles++;

      if (wvalid && wready) begin
        int unsigned owner;
        if (w_owner.size() == 0) begin
          fail("W beat before its AW was presented");
        end else begin
          owner = w_owner[0];
          count_beats[owner]++;
          pending[owner]--;
          if (wlast != (w_beats_left[0] == 1)) fail("WLAST on the wrong beat");
          w_beats_left[0]--;
          if (w_beats_left[0] == 0) begin
            void'(w_owner.pop_front());
            void'(w_beats_left.pop_front());
          end
        end
      end

      if (bvalid && bready) begin
        addr_t a;
        writes_out--;
        if (aw_issued[bid].size() == 0) fail("B with nothing outstanding");
        else a = aw_issued[bid].pop_front();
        if (bresp[1]) begin
          error_responses++;
          err_expect[$sformatf("W%0d %0d %h", bid, bresp, a)]++;
        end
      end

      // An AR is the next piece of one read client. The second piece of a split request
      // follows its first, and two clients whose next pieces are equal are told apart by
      // their acceptance cycles.
      if (arvalid && arready) begin
        piece_t p;
        int owner;
        owner = -1;
        for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
          if (ar_expect[c].size() != 0 && (ar_second < 0 || ar_second == c) &&
              ar_expect[c][0].addr == araddr && ar_expect[c][0].len == arlen &&
              (owner < 0 || ar_expect[c][0].accepted < ar_expect[owner][0].accepted))
            owner = c;
        end
        if (owner < 0) begin
          fail($sformatf("AR addr %h len %0d is no client's next piece", araddr, arlen));
        end else begin
          p = ar_expect[owner].pop_front();
          ar_second = (ar_expect[owner].size() != 0 && !ar_expect[owner][0].first) ? owner : -1;
          if (tag_client.exists(arid)) fail($sformatf("ARID %0d reused while outstanding", arid));
          tag_client[arid] = p.client - NUM_WR_CLIENTS;
          tag_addr[arid]   = araddr;
          read_len[arid]   = arlen;
          count_bursts[p.client]++;
          tags_out[p.client-NUM_WR_CLIENTS]++;
          if (tags_out[0] > tags_peak[0]) tags_peak[0] = tags_out[0];
          if (tags_out[1] > tags_peak[1]) tags_peak[1] = tags_out[1];
          if (tags_out[0] > DOPPLER_TAGS || tags_out[1] > ANGLE_TAGS)
            fail("read tags over the client limit");
        end
      end

      if (rvalid && rready) begin
        if (!tag_client.exists(rid)) begin
          fail($sformatf("R beat on ARID %0d with no read", rid));
        end else begin
          if (rresp[1]) begin
            error_responses++;
            err_expect[$sformatf("R%0d %0d %h", NUM_WR_CLIENTS + tag_client[rid], rresp, tag_addr[rid])]++;
          end
          if (rlast) begin
            release_read_beats(tag_addr[rid], read_len[rid]);
            tags_out[tag_client[rid]]--;
            tag_client.delete(rid);
          end
        end
      end

      // read responses at the clients
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        if (rd_resp_valid[c]) begin
          automatic int unsigned d = rd_resp.dest;
          count_beats[NUM_WR_CLIENTS+c]++;
          pending[NUM_WR_CLIENTS+c]--;
          if (d >= DEST_SPACE || !dest_expect[c][d].valid) begin
            fail($sformatf("read client %0d: beat for destination %0d not awaited", c, d));
          end else begin
            if (rd_resp.err != dest_expect[c][d].err)
              fail($sformatf("read client %0d destination %0d: err %0d", c, d, rd_resp.err));
            if (!dest_expect[c][d].err && rd_resp.data != dest_expect[c][d].data)
              fail($sformatf("read client %0d destination %0d: wrong data", c, d));
            dest_expect[c][d].valid = 1'b0;
            dest_used[c]--;
          end
        end
      end
      if ($countones(rd_resp_valid) > 1) fail("two read responses in one cycle");

      // write completions
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        if (wr_done[c]) begin
          write_t w;
          if (wr_accepted[c].size() == 0) begin
            fail($sformatf("wr_done of client %0d with nothing pending", c));
          end else begin
            w = wr_accepted[c].pop_front();
            if (wr_err[c] != w.err) fail($sformatf("wr_err of client %0d is %0d", c, wr_err[c]));
            for (int unsigned b = 0; b <= w.len; b++) begin
              automatic addr_t addr = w.addr + addr_t'(b * BEAT_BYTES);
              automatic beat_addr_t beat = beat_of(addr);
              busy_writes[beat]--;
              if (!in_fault_page(addr, 1'b1) && !unknown.exists(beat)) begin
                automatic beat_t merged = ref_mem.exists(beat) ? ref_mem[beat] : '0;
                for (int k = 0; k < BEAT_BYTES; k++)
                if (w.strb[b][k]) merged[8*k+:8] = w.data[b][8*k+:8];
                ref_mem[beat] = merged;
                if (!(c == WR_PCLOUD && w.strb[b] != '1)) written[beat] = 1'b1;
              end
            end
          end
        end
        if (wr_err[c] && !wr_done[c]) fail("wr_err without wr_done");
      end

      if (err_valid) begin
        err_seen[$sformatf("%s%0d %0d %h", err_write?"W" : "R", err_client, err_resp, err_addr)]++;
      end

      if (idle && (writes_out != 0 || tag_client.size() != 0 || w_owner.size() != 0))
        fail("idle_o while a burst is outstanding");

      // client buffers
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        if (wr_data_pop[c]) begin
          if (wr_beats[c].size() == 0) begin
            fail($sformatf("pop of write client %0d with no beat", c));
          end else begin
            void'(wr_beats[c].pop_front());
            void'(wr_beat_strb[c].pop_front());
          end
        end
        if (wr_req_valid[c] && wr_req_ready[c]) begin
          accept_write(c);
          offered[c] = 1'b0;
          wr_req_valid[c] <= 1'b0;
        end
      end
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          accept_read(c);
          offered[NUM_WR_CLIENTS+c] = 1'b0;
          rd_req_valid[c] <= 1'b0;
        end
      end

      // The presented beat is the head of the client buffer, updated after the port has sampled it.
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        wr_data[c] <= wr_beats[c].size() != 0 ? wr_beats[c][0] : '0;
        wr_strb[c] <= wr_beat_strb[c].size() != 0 ? wr_beat_strb[c][0] : '0;
      end

      // new requests
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        if (writes_on && !(wr_req_valid[c] && !wr_req_ready[c]) && wr_made[c] < requests && below(
                100
            ) >= gap_percent)
          make_write(c);
      end
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        if (reads_on && !(rd_req_valid[c] && !rd_req_ready[c]) && rd_made[c] < requests && below(
                100
            ) >= gap_percent)
          make_read(c);
      end
    end
  end

  // Everything in flight is lost in a reset, so the beats of cut writes are no longer checked.
  task automatic forget_traffic();
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      foreach (wr_accepted[c][k]) begin
        for (int unsigned b = 0; b <= wr_accepted[c][k].len; b++) begin
          automatic beat_addr_t beat = beat_of(wr_accepted[c][k].addr + addr_t'(b * BEAT_BYTES));
          unknown[beat] = 1'b1;
          if (ref_mem.exists(beat)) ref_mem.delete(beat);
          if (written.exists(beat)) written.delete(beat);
        end
      end
      wr_accepted[c].delete();
      wr_beats[c].delete();
      wr_beat_strb[c].delete();
      aw_expect[c].delete();
      aw_issued[c].delete();
    end
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      for (int d = 0; d < DEST_SPACE; d++) dest_expect[c][d].valid = 1'b0;
      dest_used[c] = 0;
      tags_out[c]  = 0;
    end
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      count_beats[c] = 0;
      count_bursts[c] = 0;
      count_active[c] = 0;
      pending[c] = 0;
    end
    busy_reads.delete();
    busy_writes.delete();
    foreach (ar_expect[c]) ar_expect[c].delete();
    w_owner.delete();
    w_beats_left.delete();
    tag_client.delete();
    tag_addr.delete();
    read_len.delete();
    err_expect.delete();
    err_seen.delete();
    writes_out = 0;
    aw_new = 1'b1;
    ar_second = -1;
    aw_gate_q = 1'b0;
  endtask

  task automatic check_reset_outputs();
    if (awvalid || wvalid || arvalid || bready || rready)
      fail("AXI handshake signal high in reset");
    if (|wr_req_ready || |rd_req_ready) fail("client ready high in reset");
    if (|wr_done || |rd_resp_valid || err_valid) fail("client pulse in reset");
  endtask

  // TEST SEQUENCE
  function automatic bit all_quiet();
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      if (wr_made[c] < requests && writes_on) return 0;
      if (wr_req_valid[c] || wr_accepted[c].size() != 0) return 0;
    end
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      if (rd_made[c] < requests && reads_on) return 0;
      if (rd_req_valid[c] || dest_used[c] != 0) return 0;
    end
    return idle;
  endfunction

  task automatic final_checks();
    // counters
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      if (stat_beats[c] != count_beats[c])
        fail($sformatf("client %0d beats %0d, expected %0d", c, stat_beats[c], count_beats[c]));
      if (stat_bursts[c] != count_bursts[c])
        fail($sformatf("client %0d bursts %0d, expected %0d", c, stat_bursts[c], count_bursts[c]));
      if (stat_active[c] != count_active[c])
        fail($sformatf("client %0d active %0d, expected %0d", c, stat_active[c], count_active[c]));
    end

    // error log
    foreach (err_expect[key]) begin
      if (!err_seen.exists(key) || err_seen[key] != err_expect[key])
        fail($sformatf("error log: %s expected %0d times", key, err_expect[key]));
    end
    foreach (err_seen[key]) begin
      if (!err_expect.exists(key)) fail($sformatf("error log: unexpected %s", key));
    end
    if (mode == "errors") begin
      bit [NUM_CLIENTS-1:0] logged = '0;
      foreach (err_seen[key]) begin
        automatic int client = key.substr(1, 1).atoi();
        if ((key[0] == "W") != (client < NUM_WR_CLIENTS))
          fail($sformatf("error log: client %0d in the wrong direction", client));
        logged[client] = 1'b1;
      end
      if (!logged[WR_CUBE] || !logged[NUM_WR_CLIENTS+RD_DOPPLER] || !logged[NUM_WR_CLIENTS+RD_ANGLE])
        fail($sformatf("error log: clients %b logged, expected cube writer and both readers", logged));
    end

    // memory contents of the write regions
    foreach (ref_mem[beat]) begin
      if (u_mem.peek_beat(beat) != ref_mem[beat])
        fail($sformatf("memory beat %h differs from the reference", {beat, 5'b0}));
    end
  endtask

  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("requests=%d", requests)) requests = 300;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 400_000;
    rng = 32'h1234_5678 ^ seed;
    gate_aw_on_w = mode == "aw_waits_for_w";
    reads_on = mode != "write_limit";
    writes_on = mode != "tag_limit";
    cross_percent = (mode == "tag_limit") ? 60 : 25;
    gap_percent = (mode == "tag_limit" || mode == "write_limit") ? 0 : (gate_aw_on_w ? 95 : 30);
    failures = 0;
    cycle = 0;
    aw_new = 1'b1;
    ar_second = -1;
    aw_gate_q = 1'b0;
    writes_out = 0;
    writes_peak = 0;
    split_requests = 0;
    priority_checks = 0;
    error_responses = 0;
    aw_held_cycles = 0;
    resets = 0;
    b_held_cycles = 0;
    wr_req_valid = '0;
    rd_req_valid = '0;
    wr_req = '0;
    wr_data = '0;
    wr_strb = '0;
    rd_req = '0;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      count_beats[c] = 0;
      count_bursts[c] = 0;
      count_active[c] = 0;
      pending[c] = 0;
      offered[c] = 1'b0;
    end
    for (int c = 0; c < NUM_WR_CLIENTS; c++) wr_made[c] = 0;
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      rd_made[c]   = 0;
      dest_next[c] = 0;
      dest_used[c] = 0;
      tags_out[c]  = 0;
      tags_peak[c] = 0;
      for (int d = 0; d < DEST_SPACE; d++) dest_expect[c][d].valid = 1'b0;
    end

    // read regions hold a known pattern
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      for (int unsigned offset = 0; offset < REGION_BYTES; offset += BEAT_BYTES) begin
        automatic addr_t addr = READ_BASE + addr_t'(c * REGION_BYTES) + addr_t'(offset);
        u_mem.poke_beat(beat_of(addr), pattern_beat(addr), '1);
        ref_mem[beat_of(addr)] = pattern_beat(addr);
      end
    end
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      automatic addr_t page = WRITE_BASE + addr_t'(c * REGION_BYTES) + WRITE_FAULT_PAGE;
      u_mem.inject_error(page, page + 4095, RESP_SLVERR, 1'b0, 1'b1);
    end
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      automatic addr_t page = READ_BASE + addr_t'(c * REGION_BYTES) + READ_FAULT_PAGE;
      u_mem.inject_error(page, page + 4095, RESP_DECERR, 1'b1, 1'b0);
    end
    if (mode == "write_limit") begin
      for (int id = 0; id < NUM_WR_CLIENTS; id++) u_mem.extra_write_latency[id] = 300;
    end

    repeat (5) @(posedge clk);
    if (idle !== 1'b0 && idle !== 1'b1) fail("idle_o unknown in reset");
    check_reset_outputs();
    @(negedge clk);
    rst_n = 1'b1;

    // Reset in mid-traffic, with client requests held through it.
    if (mode == "reset") begin
      while (cycle < 3000) @(posedge clk);
      @(negedge clk);
      if (idle) fail("the port was idle when the reset came");
      rst_n = 1'b0;
      resets++;
      forget_traffic();
      repeat (6) begin
        @(negedge clk);
        check_reset_outputs();
      end
      if (wr_req_valid == '0 && rd_req_valid == '0) fail("no request held through the reset");
      rst_n = 1'b1;
    end

    while (!all_quiet()) begin
      @(posedge clk);
      if (cycle > longint'(watchdog)) begin
        $display("TEST FAILED watchdog after %0d cycles", cycle);
        $fatal(1, "TEST FAILED watchdog");
      end
    end
    repeat (4) @(posedge clk);
    final_checks();

    $display("mode %s: %0d cycles, %0d split requests, %0d priority checks, %0d error responses",
             mode, cycle, split_requests, priority_checks, error_responses);
    $display("AW held for W in %0d cycles, B held in %0d cycles", aw_held_cycles, b_held_cycles);
    $display("peaks: %0d writes outstanding, %0d Doppler tags, %0d angle tags", writes_peak,
             tags_peak[0], tags_peak[1]);
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      $display("client %0d: %0d beats, %0d bursts, %0d active cycles", c, stat_beats[c],
               stat_bursts[c], stat_active[c]);
    end
    if (gate_aw_on_w && aw_held_cycles == 0) fail("the slave never held AW for W");
    if (mode == "errors" && b_held_cycles == 0) fail("no failing B waited behind a read error");
    if (mode == "write_limit" && writes_peak != MAX_WRITES)
      fail($sformatf("write limit not reached, peak %0d", writes_peak));
    if (mode == "tag_limit" && (tags_peak[0] != DOPPLER_TAGS || tags_peak[1] != ANGLE_TAGS))
      fail("tag limits not reached");
    if (mode == "random" && (split_requests == 0 || error_responses == 0 || priority_checks == 0))
      fail("random traffic missed splits, errors or write contention");
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED %0d errors", failures);
    $finish;
  end

endmodule
