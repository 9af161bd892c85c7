// Shared AXI4 master with burst arbitration and read tags.
`include "sgr_assert.svh"

module sgr_mem_port
  import sgr_pkg::*;
(
  input  logic                                               clk_i,
  input  logic                                               rst_ni,
  // WRITE CLIENTS
  input  logic     [               NUM_WR_CLIENTS-1:0]       wr_req_valid_i,
  output logic     [               NUM_WR_CLIENTS-1:0]       wr_req_ready_o,
  input  wr_req_t  [               NUM_WR_CLIENTS-1:0]       wr_req_i,
  input  beat_t    [               NUM_WR_CLIENTS-1:0]       wr_data_i,
  input  strb_t    [               NUM_WR_CLIENTS-1:0]       wr_strb_i,
  output logic     [               NUM_WR_CLIENTS-1:0]       wr_data_pop_o,
  output logic     [               NUM_WR_CLIENTS-1:0]       wr_done_o,
  output logic     [               NUM_WR_CLIENTS-1:0]       wr_err_o,
  // READ CLIENTS
  input  logic     [               NUM_RD_CLIENTS-1:0]       rd_req_valid_i,
  output logic     [               NUM_RD_CLIENTS-1:0]       rd_req_ready_o,
  input  rd_req_t  [               NUM_RD_CLIENTS-1:0]       rd_req_i,
  output logic     [               NUM_RD_CLIENTS-1:0]       rd_resp_valid_o,
  output rd_resp_t                                           rd_resp_o,
  // ERROR LOG AND COUNTERS
  output logic                                               err_valid_o,
  output logic                                               err_write_o,
  output logic     [                     CLIENT_W-1:0]       err_client_o,
  output logic     [                              1:0]       err_resp_o,
  output addr_t                                              err_addr_o,
  output logic     [NUM_WR_CLIENTS+NUM_RD_CLIENTS-1:0][31:0] stat_beats_o,
  output logic     [NUM_WR_CLIENTS+NUM_RD_CLIENTS-1:0][31:0] stat_bursts_o,
  output logic     [NUM_WR_CLIENTS+NUM_RD_CLIENTS-1:0][31:0] stat_active_o,
  output logic                                               idle_o,
  // AXI4 MASTER
  output logic     [                     AXI_ID_W-1:0]       m_axi_awid_o,
  output addr_t                                              m_axi_awaddr_o,
  output logic     [                    AXI_LEN_W-1:0]       m_axi_awlen_o,
  output logic     [                              2:0]       m_axi_awsize_o,
  output logic     [                              1:0]       m_axi_awburst_o,
  output logic     [                              3:0]       m_axi_awcache_o,
  output logic     [                              2:0]       m_axi_awprot_o,
  output logic                                               m_axi_awvalid_o,
  input  logic                                               m_axi_awready_i,
  output beat_t                                              m_axi_wdata_o,
  output strb_t                                              m_axi_wstrb_o,
  output logic                                               m_axi_wlast_o,
  output logic                                               m_axi_wvalid_o,
  input  logic                                               m_axi_wready_i,
  input  logic     [                     AXI_ID_W-1:0]       m_axi_bid_i,
  input  logic     [                              1:0]       m_axi_bresp_i,
  input  logic                                               m_axi_bvalid_i,
  output logic                                               m_axi_bready_o,
  output logic     [                     AXI_ID_W-1:0]       m_axi_arid_o,
  output addr_t                                              m_axi_araddr_o,
  output logic     [                    AXI_LEN_W-1:0]       m_axi_arlen_o,
  output logic     [                              2:0]       m_axi_arsize_o,
  output logic     [                              1:0]       m_axi_arburst_o,
  output logic     [                              3:0]       m_axi_arcache_o,
  output logic     [                              2:0]       m_axi_arprot_o,
  output logic                                               m_axi_arvalid_o,
  input  logic                                               m_axi_arready_i,
  input  logic     [                     AXI_ID_W-1:0]       m_axi_rid_i,
  input  beat_t                                              m_axi_rdata_i,
  input  logic     [                              1:0]       m_axi_rresp_i,
  input  logic                                               m_axi_rlast_i,
  input  logic                                               m_axi_rvalid_i,
  output logic                                               m_axi_rready_o
);

  localparam int unsigned NUM_CLIENTS = NUM_WR_CLIENTS + NUM_RD_CLIENTS;
  localparam int unsigned TAG_W = $clog2(NUM_TAGS);
  localparam int unsigned SLOT_W = $clog2(MAX_WRITES);
  localparam int unsigned RESERVE_W = $clog2(NUM_TAGS + 1);
  localparam int unsigned PAGE_BEAT_W = 7;  // beat index inside a 4 KiB page
  localparam int unsigned PAGE_LSB = 12;
  localparam int unsigned BEAT_LSB = 5;
  localparam int unsigned CMD_DEPTH = 4;
  localparam int unsigned CUBE_SLOTS = 4;  // write slots only the cube writer may take
  localparam int unsigned CMD_PTR_W = $clog2(CMD_DEPTH);
  localparam int unsigned PENDING_W = 10;  // accepted beats not yet moved, per client
  localparam logic [2:0] FULL_SIZE = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_BUFFERABLE = 4'b0011;

  typedef logic [BURST_LEN_W-1:0] len_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SLOT_W-1:0] slot_t;

  // One request cut at the 4 KiB boundary it may cross.
  typedef struct packed {
    addr_t addr;
    len_t len;
    logic split;  // a second piece follows
    addr_t next_addr;
    len_t next_len;
  } pieces_t;

  typedef struct packed {
    logic [1:0] client;
    len_t       len;
  } wcmd_t;

  function automatic pieces_t cut_request(addr_t addr, len_t len);
    pieces_t                 cut;
    logic    [PAGE_BEAT_W:0] end_beat;
    end_beat = {1'b0, addr[PAGE_LSB-1:BEAT_LSB]} + PAGE_BEAT_W'(len);
    cut.addr = addr;
    cut.split = end_beat[PAGE_BEAT_W];
    cut.len = cut.split ? len_t'(~addr[PAGE_LSB-1:BEAT_LSB]) : len;
    cut.next_addr = {addr[AXI_ADDR_W-1:PAGE_LSB] + 1'b1, PAGE_LSB'(0)};
    cut.next_len = len_t'(end_beat);
    return cut;
  endfunction

  // CLIENT REQUEST SLICES
  // Arbitration, the 4 KiB cut and the tag limit work from these registers, so that no request
  // input reaches an output in its own cycle and every ready output comes from a flop.
  logic [NUM_WR_CLIENTS-1:0] wr_held;  // request in the client's slice
  wr_req_t [NUM_WR_CLIENTS-1:0] wr_held_req;
  logic [NUM_WR_CLIENTS-1:0] wr_accept;
  logic [NUM_WR_CLIENTS-1:0] wr_grant;
  logic [NUM_RD_CLIENTS-1:0] rd_held;
  rd_req_t [NUM_RD_CLIENTS-1:0] rd_held_req;
  logic [NUM_RD_CLIENTS-1:0] rd_accept;
  logic [NUM_RD_CLIENTS-1:0] rd_grant;

  for (genvar c = 0; c < NUM_WR_CLIENTS; c++) begin : g_wr_slice
    sgr_mem_slice #(
      .WIDTH($bits(wr_req_t))
    ) u_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wr_req_valid_i[c]),
      .in_ready_o (wr_req_ready_o[c]),
      .in_data_i  (wr_req_i[c]),
      .out_valid_o(wr_held[c]),
      .out_ready_i(wr_grant[c]),
      .out_data_o (wr_held_req[c])
    );
  end

  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_rd_slice
    sgr_mem_slice #(
      .WIDTH($bits(rd_req_t))
    ) u_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_req_valid_i[c]),
      .in_ready_o (rd_req_ready_o[c]),
      .in_data_i  (rd_req_i[c]),
      .out_valid_o(rd_held[c]),
      .out_ready_i(rd_grant[c]),
      .out_data_o (rd_held_req[c])
    );
  end

  assign wr_accept = wr_req_valid_i & wr_req_ready_o;
  assign rd_accept = rd_req_valid_i & rd_req_ready_o;

  // READ ARBITER
  logic [NUM_RD_CLIENTS-1:0] rd_eligible;
  logic [NUM_RD_CLIENTS-1:0][RESERVE_W-1:0] reserved_q, reserved_d;
  logic rd_turn_q;  // read client preferred in the next tie
  logic rs_valid_q;
  logic rs_client_q;
  pieces_t rs_cut_q;
  logic [DEST_W-1:0] rs_dest_q;
  pieces_t rd_cut[NUM_RD_CLIENTS];

  always_comb begin
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      logic [RESERVE_W:0] need;
      logic [RESERVE_W:0] limit;
      rd_cut[c] = cut_request(rd_held_req[c].addr, rd_held_req[c].len);
      limit = (c == RD_DOPPLER) ? (RESERVE_W + 1)'(DOPPLER_TAGS) : (RESERVE_W + 1)'(ANGLE_TAGS);
      need = {1'b0, reserved_q[c]} + (rd_cut[c].split ? 2 : 1);
      rd_eligible[c] = rd_held[c] && !rs_valid_q && (need <= limit);
    end
    rd_grant = '0;
    if (rd_eligible[rd_turn_q]) rd_grant[rd_turn_q] = 1'b1;
    else if (rd_eligible[!rd_turn_q]) rd_grant[!rd_turn_q] = 1'b1;
  end

  // READ SPLIT AND AR
  logic ar_load;
  logic [NUM_TAGS-1:0] tag_busy_q;
  tag_t free_tag;
  logic arvalid_q;
  logic [AXI_ID_W-1:0] arid_q;
  addr_t araddr_q;
  len_t arlen_q;
  logic ar_client_q;

  always_comb begin
    free_tag = '0;
    for (int t = NUM_TAGS - 1; t >= 0; t--) begin
      if (!tag_busy_q[t]) free_tag = tag_t'(t);
    end
  end

  // Reservations at grant cover every piece, so a free tag always exists here.
  assign ar_load = rs_valid_q && (!arvalid_q || m_axi_arready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rs_valid_q <= 1'b0;
      rd_turn_q  <= 1'b0;
    end else begin
      if (|rd_grant) begin
        rs_valid_q <= 1'b1;
        rd_turn_q  <= !rd_grant[1];
      end else if (ar_load && !rs_cut_q.split) begin
        rs_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (|rd_grant) begin
      rs_client_q <= rd_grant[1];
      rs_cut_q <= rd_cut[rd_grant[1]];
      rs_dest_q <= rd_held_req[rd_grant[1]].dest;
    end else if (ar_load) begin
      rs_cut_q.addr <= rs_cut_q.next_addr;
      rs_cut_q.len <= rs_cut_q.next_len;
      rs_cut_q.split <= 1'b0;
      rs_dest_q <= rs_dest_q + DEST_W'(rs_cut_q.len) + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arvalid_q <= 1'b0;
    end else if (ar_load) begin
      arvalid_q <= 1'b1;
    end else if (m_axi_arready_i) begin
      arvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      arid_q <= AXI_ID_W'(free_tag);
      araddr_q <= rs_cut_q.addr;
      arlen_q <= rs_cut_q.len;
      ar_client_q <= rs_client_q;
    end
  end

  assign m_axi_arid_o = arid_q;
  assign m_axi_araddr_o = araddr_q;
  assign m_axi_arlen_o = AXI_LEN_W'(arlen_q);
  assign m_axi_arsize_o = FULL_SIZE;
  assign m_axi_arburst_o = BURST_INCR;
  assign m_axi_arcache_o = CACHE_BUFFERABLE;
  assign m_axi_arprot_o = 3'b000;
  assign m_axi_arvalid_o = arvalid_q;

  // TAG TABLE
  logic [NUM_TAGS-1:0] tag_client_q;
  logic [NUM_TAGS-1:0][DEST_W-1:0] tag_dest_q;
  len_t [NUM_TAGS-1:0] tag_left_q;  // beats after the next one
  addr_t [NUM_TAGS-1:0] tag_addr_q;

  // R STAGE
  logic r_valid_q;
  tag_t r_tag_q;
  beat_t r_data_q;
  logic [1:0] r_resp_q;
  logic r_last_q;
  logic r_known;
  logic r_client;
  logic r_error;
  logic r_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid_i && m_axi_rready_o;
    end
  end

  // The beat registers load every cycle and r_valid_q qualifies them, which keeps wide
  // enables off the R path.
  always_ff @(posedge clk_i) begin
    r_tag_q  <= tag_t'(m_axi_rid_i);
    r_data_q <= m_axi_rdata_i;
    r_resp_q <= m_axi_rresp_i;
    r_last_q <= m_axi_rlast_i;
  end

  // RREADY follows the synchronized reset, so it is high from the first cycle out of reset.
  assign m_axi_rready_o = rst_ni;

  // A beat whose tag is not outstanding is dropped, and an assertion reports it.
  assign r_known = r_valid_q && tag_busy_q[r_tag_q];
  assign r_client = tag_client_q[r_tag_q];
  assign r_error = r_known && r_resp_q[1];
  assign r_free = r_known && r_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_busy_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (ar_load && free_tag == tag_t'(t)) tag_busy_q[t] <= 1'b1;
        else if (r_free && r_tag_q == tag_t'(t)) tag_busy_q[t] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (ar_load && free_tag == tag_t'(t)) begin
        tag_client_q[t] <= rs_client_q;
        tag_dest_q[t]   <= rs_dest_q;
        tag_left_q[t]   <= rs_cut_q.len;
        tag_addr_q[t]   <= rs_cut_q.addr;
      end else if (r_known && r_tag_q == tag_t'(t)) begin
        tag_dest_q[t] <= tag_dest_q[t] + 1'b1;
        tag_left_q[t] <= tag_left_q[t] - 1'b1;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      reserved_d[c] = reserved_q[c];
      if (rd_grant[c])
        reserved_d[c] = reserved_d[c] + (rd_cut[c].split ? RESERVE_W'(2) : RESERVE_W'(1));
      if (r_free && r_client == c[0]) reserved_d[c] = reserved_d[c] - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reserved_q <= '0;
    else reserved_q <= reserved_d;
  end

  // READ RESPONSE
  logic [NUM_RD_CLIENTS-1:0] rd_resp_valid_q;
  rd_resp_t rd_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_resp_valid_q <= '0;
    end else begin
      rd_resp_valid_q <= '0;
      if (r_known) rd_resp_valid_q[r_client] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_resp_q.dest <= tag_dest_q[r_tag_q];
    rd_resp_q.err  <= r_resp_q[1];
    rd_resp_q.data <= r_data_q;
  end

  assign rd_resp_valid_o = rd_resp_valid_q;
  assign rd_resp_o = rd_resp_q;

  // WRITE ARBITER, FIXED PRIORITY
  // The other clients may hold at most MAX_WRITES - CUBE_SLOTS slots, counting both pieces of a
  // split request. Their B responses can be held back by the slave for a long time, and without
  // the reserve their queued bursts would take every slot from the cube writer and ingress would
  // overflow.
  logic [1:0] wr_grant_index;
  logic ws_valid_q;
  logic [1:0] ws_client_q;
  pieces_t ws_cut_q;
  logic [SLOT_W:0] other_busy_q;
  logic other_room;

  assign other_room = 32'(other_busy_q) + 2 <= MAX_WRITES - CUBE_SLOTS;

  always_comb begin
    wr_grant = '0;
    wr_grant_index = '0;
    if (!ws_valid_q) begin
      for (int c = NUM_WR_CLIENTS - 1; c >= 0; c--) begin
        if (wr_held[c] && (c == WR_CUBE || other_room)) begin
          wr_grant = '0;
          wr_grant[c] = 1'b1;
          wr_grant_index = 2'(c);
        end
      end
    end
  end

  // WRITE SPLIT AND AW
  logic aw_load;
  logic [MAX_WRITES-1:0] slot_busy_q;
  slot_t free_slot;
  logic cmd_full;
  logic awvalid_q;
  logic [1:0] awid_q;
  addr_t awaddr_q;
  len_t awlen_q;

  always_comb begin
    free_slot = '0;
    for (int s = MAX_WRITES - 1; s >= 0; s--) begin
      if (!slot_busy_q[s]) free_slot = slot_t'(s);
    end
  end

  // AW and its W command enter together, so W is never presented before its AW.
  assign aw_load = ws_valid_q && (!awvalid_q || m_axi_awready_i) && !(&slot_busy_q) && !cmd_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ws_valid_q <= 1'b0;
    end else if (|wr_grant) begin
      ws_valid_q <= 1'b1;
    end else if (aw_load && !ws_cut_q.split) begin
      ws_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|wr_grant) begin
      ws_client_q <= wr_grant_index;
      ws_cut_q <= cut_request(wr_held_req[wr_grant_index].addr, wr_held_req[wr_grant_index].len);
    end else if (aw_load) begin
      ws_cut_q.addr  <= ws_cut_q.next_addr;
      ws_cut_q.len   <= ws_cut_q.next_len;
      ws_cut_q.split <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_q <= 1'b0;
    end else if (aw_load) begin
      awvalid_q <= 1'b1;
    end else if (m_axi_awready_i) begin
      awvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      awid_q   <= ws_client_q;
      awaddr_q <= ws_cut_q.addr;
      awlen_q  <= ws_cut_q.len;
    end
  end

  assign m_axi_awid_o = AXI_ID_W'(awid_q);
  assign m_axi_awaddr_o = awaddr_q;
  assign m_axi_awlen_o = AXI_LEN_W'(awlen_q);
  assign m_axi_awsize_o = FULL_SIZE;
  assign m_axi_awburst_o = BURST_INCR;
  assign m_axi_awcache_o = CACHE_BUFFERABLE;
  assign m_axi_awprot_o = 3'b000;
  assign m_axi_awvalid_o = awvalid_q;

  // WRITE SLOT TABLE AND PER-ID ORDER
  addr_t [MAX_WRITES-1:0] slot_addr_q;
  logic [MAX_WRITES-1:0] slot_last_q;  // last piece of its request
  slot_t [NUM_WR_CLIENTS-1:0][MAX_WRITES-1:0] order_q;
  logic [NUM_WR_CLIENTS-1:0][SLOT_W-1:0] order_head_q;
  logic [NUM_WR_CLIENTS-1:0][SLOT_W-1:0] order_tail_q;
  logic b_pop;
  logic [1:0] b_client;
  slot_t b_slot;

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      slot_addr_q[free_slot] <= ws_cut_q.addr;
      slot_last_q[free_slot] <= !ws_cut_q.split;
      order_q[ws_client_q][order_tail_q[ws_client_q]] <= free_slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q  <= '0;
      order_head_q <= '0;
      order_tail_q <= '0;
    end else begin
      for (int s = 0; s < MAX_WRITES; s++) begin
        if (aw_load && free_slot == slot_t'(s)) slot_busy_q[s] <= 1'b1;
        else if (b_pop && b_slot == slot_t'(s)) slot_busy_q[s] <= 1'b0;
      end
      if (aw_load) order_tail_q[ws_client_q] <= order_tail_q[ws_client_q] + 1'b1;
      if (b_pop) order_head_q[b_client] <= order_head_q[b_client] + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      other_busy_q <= '0;
    end else begin
      other_busy_q <= other_busy_q
        + ((aw_load && ws_client_q != 2'(WR_CUBE)) ? (SLOT_W + 1)'(1) : '0)
        - ((b_pop && b_client != 2'(WR_CUBE)) ? (SLOT_W + 1)'(1) : '0);
    end
  end

  // W COMMANDS
  wcmd_t [CMD_DEPTH-1:0] cmd_q;
  logic [CMD_PTR_W-1:0] cmd_head_q;
  logic [CMD_PTR_W-1:0] cmd_tail_q;
  logic [CMD_PTR_W:0] cmd_count_q;
  wcmd_t cmd_head;
  logic cmd_pop;
  logic w_load;
  len_t w_beat_q;

  assign cmd_full = cmd_count_q == (CMD_PTR_W + 1)'(CMD_DEPTH);
  assign cmd_head = cmd_q[cmd_head_q];

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      cmd_q[cmd_tail_q].client <= ws_client_q;
      cmd_q[cmd_tail_q].len <= ws_cut_q.len;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_head_q  <= '0;
      cmd_tail_q  <= '0;
      cmd_count_q <= '0;
    end else begin
      if (aw_load) cmd_tail_q <= cmd_tail_q + 1'b1;
      if (cmd_pop) cmd_head_q <= cmd_head_q + 1'b1;
      cmd_count_q <= cmd_count_q + (CMD_PTR_W + 1)'(aw_load) - (CMD_PTR_W + 1)'(cmd_pop);
    end
  end

  // W DATA
  logic wvalid_q;
  beat_t wdata_q;
  strb_t wstrb_q;
  logic wlast_q;
  logic [1:0] wclient_q;
  logic w_fire;

  assign w_fire  = wvalid_q && m_axi_wready_i;
  assign w_load  = (cmd_count_q != '0) && (!wvalid_q || m_axi_wready_i);
  assign cmd_pop = w_load && (w_beat_q == cmd_head.len);

  always_comb begin
    wr_data_pop_o = '0;
    if (w_load) wr_data_pop_o[cmd_head.client] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wvalid_q <= 1'b0;
      w_beat_q <= '0;
    end else begin
      if (w_load) begin
        wvalid_q <= 1'b1;
        w_beat_q <= cmd_pop ? '0 : w_beat_q + 1'b1;
      end else if (m_axi_wready_i) begin
        wvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      wdata_q   <= wr_data_i[cmd_head.client];
      wstrb_q   <= wr_strb_i[cmd_head.client];
      wlast_q   <= cmd_pop;
      wclient_q <= cmd_head.client;
    end
  end

  assign m_axi_wdata_o  = wdata_q;
  assign m_axi_wstrb_o  = wstrb_q;
  assign m_axi_wlast_o  = wlast_q;
  assign m_axi_wvalid_o = wvalid_q;

  // B QUEUE
  logic [1:0][AXI_ID_W-1:0] bq_id_q;
  logic [1:0][1:0] bq_resp_q;
  logic [1:0] bq_count_q;
  logic [1:0] bq_count_d;
  logic bready_q;
  logic b_push;
  logic b_error;

  assign b_push = m_axi_bvalid_i && bready_q;
  assign b_client = bq_id_q[0][1:0];
  assign b_error = bq_resp_q[0][1];
  assign b_slot = order_q[b_client][order_head_q[b_client]];

  // A failing B waits a cycle while a read error takes the error log.
  assign b_pop = (bq_count_q != '0) && !(b_error && r_error);
  assign bq_count_d = bq_count_q + (b_push ? 2'd1 : 2'd0) - (b_pop ? 2'd1 : 2'd0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bq_count_q <= '0;
      bready_q   <= 1'b0;
    end else begin
      bq_count_q <= bq_count_d;
      bready_q   <= bq_count_d < 2'd2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_pop) begin
      bq_id_q[0]   <= bq_id_q[1];
      bq_resp_q[0] <= bq_resp_q[1];
    end
    if (b_push) begin
      if (bq_count_q == 2'd0 || (bq_count_q == 2'd1 && b_pop)) begin
        bq_id_q[0]   <= m_axi_bid_i;
        bq_resp_q[0] <= m_axi_bresp_i;
      end else begin
        bq_id_q[1]   <= m_axi_bid_i;
        bq_resp_q[1] <= m_axi_bresp_i;
      end
    end
  end

  assign m_axi_bready_o = bready_q;

  // WRITE COMPLETION
  logic [NUM_WR_CLIENTS-1:0] err_acc_q;
  logic [NUM_WR_CLIENTS-1:0] wr_done_q;
  logic [NUM_WR_CLIENTS-1:0] wr_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_acc_q <= '0;
      wr_done_q <= '0;
      wr_err_q  <= '0;
    end else begin
      wr_done_q <= '0;
      wr_err_q  <= '0;
      if (b_pop) begin
        if (slot_last_q[b_slot]) begin
          wr_done_q[b_client] <= 1'b1;
          wr_err_q[b_client]  <= err_acc_q[b_client] || b_error;
          err_acc_q[b_client] <= 1'b0;
        end else begin
          err_acc_q[b_client] <= err_acc_q[b_client] || b_error;
        end
      end
    end
  end

  assign wr_done_o = wr_done_q;
  assign wr_err_o  = wr_err_q;

  // ERROR LOG
  logic err_valid_q;
  logic err_write_q;
  logic [CLIENT_W-1:0] err_client_q;
  logic [1:0] err_resp_q;
  addr_t err_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) err_valid_q <= 1'b0;
    else err_valid_q <= r_error || (b_pop && b_error);
  end

  always_ff @(posedge clk_i) begin
    if (r_error) begin
      err_write_q  <= 1'b0;
      err_client_q <= CLIENT_W'(NUM_WR_CLIENTS) + CLIENT_W'(r_client);
      err_resp_q   <= r_resp_q;
      err_addr_q   <= tag_addr_q[r_tag_q];
    end else if (b_pop && b_error) begin
      err_write_q  <= 1'b1;
      err_client_q <= CLIENT_W'(b_client);
      err_resp_q   <= bq_resp_q[0];
      err_addr_q   <= slot_addr_q[b_slot];
    end
  end

  assign err_valid_o  = err_valid_q;
  assign err_write_o  = err_write_q;
  assign err_client_o = err_client_q;
  assign err_resp_o   = err_resp_q;
  assign err_addr_o   = err_addr_q;

  // CLIENT COUNTERS
  logic [NUM_CLIENTS-1:0] beat_event_q;
  logic [NUM_CLIENTS-1:0] burst_event_q;
  logic [NUM_CLIENTS-1:0] active_q;
  logic [NUM_CLIENTS-1:0][PENDING_W-1:0] pending_q;
  logic [NUM_CLIENTS-1:0][31:0] stat_beats_q;
  logic [NUM_CLIENTS-1:0][31:0] stat_bursts_q;
  logic [NUM_CLIENTS-1:0][31:0] stat_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_event_q <= '0;
      burst_event_q <= '0;
      active_q <= '0;
      pending_q <= '0;
    end else begin
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        beat_event_q[c] <= w_fire && wclient_q == 2'(c);
        burst_event_q[c] <= awvalid_q && m_axi_awready_i && awid_q == 2'(c);
        active_q[c] <= wr_req_valid_i[c] || pending_q[c] != '0;
        pending_q[c] <= pending_q[c] + (wr_accept[c] ? PENDING_W'(wr_req_i[c].len) + 1'b1 : '0)
            - PENDING_W'(w_fire && wclient_q == 2'(c));
      end
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        beat_event_q[NUM_WR_CLIENTS+c] <= rd_resp_valid_q[c];
        burst_event_q[NUM_WR_CLIENTS+c] <= arvalid_q && m_axi_arready_i && ar_client_q == c[0];
        active_q[NUM_WR_CLIENTS+c] <= rd_req_valid_i[c] || pending_q[NUM_WR_CLIENTS+c] != '0;
        pending_q[NUM_WR_CLIENTS+c] <= pending_q[NUM_WR_CLIENTS+c]
            + (rd_accept[c] ? PENDING_W'(rd_req_i[c].len) + 1'b1 : '0)
            - PENDING_W'(rd_resp_valid_q[c]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_beats_q  <= '0;
      stat_bursts_q <= '0;
      stat_active_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        if (beat_event_q[c]) stat_beats_q[c] <= stat_beats_q[c] + 1'b1;
        if (burst_event_q[c]) stat_bursts_q[c] <= stat_bursts_q[c] + 1'b1;
        if (active_q[c]) stat_active_q[c] <= stat_active_q[c] + 1'b1;
      end
    end
  end

  assign stat_beats_o = stat_beats_q;
  assign stat_bursts_o = stat_bursts_q;
  assign stat_active_o = stat_active_q;

  // IDLE
  assign idle_o = (wr_held == '0) && (rd_held == '0)
      && !rs_valid_q && !arvalid_q && (tag_busy_q == '0) && !r_valid_q
      && !ws_valid_q && !awvalid_q && (cmd_count_q == '0) && !wvalid_q
      && (bq_count_q == '0) && (slot_busy_q == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [5:0] writes_outstanding_q;
  len_t aw_len_fifo_q[$];
  len_t w_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_outstanding_q <= '0;
      w_count_q <= '0;
      aw_len_fifo_q.delete();
    end else begin
      writes_outstanding_q <= writes_outstanding_q
          + 6'(m_axi_awvalid_o && m_axi_awready_i) - 6'(m_axi_bvalid_i && m_axi_bready_o);
      if (aw_load) aw_len_fifo_q.push_back(ws_cut_q.len);
      if (w_fire) begin
        w_count_q <= m_axi_wlast_o ? '0 : w_count_q + 1'b1;
        if (m_axi_wlast_o && aw_len_fifo_q.size() != 0) void'(aw_len_fifo_q.pop_front());
      end
    end
  end
`endif

  `SGR_ASSERT(aw_stable_a, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable
                           ({m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o}))
  `SGR_ASSERT(w_stable_a, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable
                          ({m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}))
  `SGR_ASSERT(ar_stable_a, m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable
                           ({m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o}))
  `SGR_ASSERT(
      aw_page_a,
      m_axi_awvalid_o |-> {1'b0, m_axi_awaddr_o[PAGE_LSB-1:BEAT_LSB]} + m_axi_awlen_o[PAGE_BEAT_W:0] < 8'd128)
  `SGR_ASSERT(
      ar_page_a,
      m_axi_arvalid_o |-> {1'b0, m_axi_araddr_o[PAGE_LSB-1:BEAT_LSB]} + m_axi_arlen_o[PAGE_BEAT_W:0] < 8'd128)
  `SGR_ASSERT(aw_len_a, m_axi_awvalid_o |-> 32'(m_axi_awlen_o) < MAX_BURST)
  `SGR_ASSERT(ar_len_a, m_axi_arvalid_o |-> 32'(m_axi_arlen_o) < MAX_BURST)
  `SGR_ASSERT(wr_align_a, |wr_grant |-> wr_held_req[wr_grant_index].addr[BEAT_LSB-1:0] == '0)
  `SGR_ASSERT(rd_align_a, |rd_grant |-> rd_held_req[rd_grant[1]].addr[BEAT_LSB-1:0] == '0)
  `SGR_ASSERT(tag_unique_a, ar_load |-> !tag_busy_q[free_tag])
  `SGR_ASSERT(r_tag_known_a, r_valid_q |-> tag_busy_q[r_tag_q])
  `SGR_ASSERT(r_last_a, r_known |-> r_last_q == (tag_left_q[r_tag_q] == '0))
  `SGR_ASSERT(slot_free_a, aw_load |-> !slot_busy_q[free_slot])
  `SGR_ASSERT(b_id_a, m_axi_bvalid_i && m_axi_bready_o |-> 32'(m_axi_bid_i) < NUM_WR_CLIENTS)
  `SGR_ASSERT(b_known_a, b_pop |-> slot_busy_q[b_slot])
  `SGR_ASSERT(
      wlast_a,
      w_fire && aw_len_fifo_q.size() != 0 |-> m_axi_wlast_o == (w_count_q == aw_len_fifo_q[0]))
  `SGR_ASSERT(writes_bound_a, 32'(writes_outstanding_q) <= MAX_WRITES)
  `SGR_ASSERT(cube_reserve_a, 32'(other_busy_q) <= MAX_WRITES - CUBE_SLOTS)
  `SGR_ASSERT(reserve_doppler_a, 32'(reserved_q[RD_DOPPLER]) <= DOPPLER_TAGS)
  `SGR_ASSERT(reserve_angle_a, 32'(reserved_q[RD_ANGLE]) <= ANGLE_TAGS)
  `SGR_ASSERT(bq_bound_a, bq_count_q <= 2'd2)
  `SGR_ASSERT(reset_quiet_a, !$past(rst_ni)
                             |-> !m_axi_awvalid_o && !m_axi_wvalid_o && !m_axi_arvalid_o)

endmodule
