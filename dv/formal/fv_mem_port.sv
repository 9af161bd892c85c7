module fv_mem_port
  import sgr_pkg::*;
(
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic    [NUM_WR_CLIENTS-1:0] wr_req_valid_i,
  input wr_req_t [NUM_WR_CLIENTS-1:0] wr_req_i,
  input beat_t   [NUM_WR_CLIENTS-1:0] wr_data_i,
  input strb_t   [NUM_WR_CLIENTS-1:0] wr_strb_i,
  input logic    [NUM_RD_CLIENTS-1:0] rd_req_valid_i,
  input rd_req_t [NUM_RD_CLIENTS-1:0] rd_req_i,
  input logic                         m_axi_awready_i,
  input logic                         m_axi_wready_i,
  input logic    [      AXI_ID_W-1:0] m_axi_bid_i,
  input logic    [               1:0] m_axi_bresp_i,
  input logic                         m_axi_bvalid_i,
  input logic                         m_axi_arready_i,
  input logic    [      AXI_ID_W-1:0] m_axi_rid_i,
  input beat_t                        m_axi_rdata_i,
  input logic    [               1:0] m_axi_rresp_i,
  input logic                         m_axi_rlast_i,
  input logic                         m_axi_rvalid_i,
  input logic    [               1:0] pick_client_i,
  input logic                         pick_now_i
);

  localparam int unsigned NUM_CLIENTS = NUM_WR_CLIENTS + NUM_RD_CLIENTS;
  localparam int unsigned PAGE_LSB = 12;
  localparam int unsigned BEAT_LSB = 5;
  localparam int unsigned COUNT_W = 6;

  logic     [NUM_WR_CLIENTS-1:0]       wr_req_ready;
  logic     [NUM_WR_CLIENTS-1:0]       wr_data_pop;
  logic     [NUM_WR_CLIENTS-1:0]       wr_done;
  logic     [NUM_WR_CLIENTS-1:0]       wr_err;
  logic     [NUM_RD_CLIENTS-1:0]       rd_req_ready;
  logic     [NUM_RD_CLIENTS-1:0]       rd_resp_valid;
  rd_resp_t                            rd_resp;
  logic                                err_valid;
  logic                                err_write;
  logic     [      CLIENT_W-1:0]       err_client;
  logic     [               1:0]       err_resp;
  addr_t                               err_addr;
  logic     [   NUM_CLIENTS-1:0][31:0] stat_beats;
  logic     [   NUM_CLIENTS-1:0][31:0] stat_bursts;
  logic     [   NUM_CLIENTS-1:0][31:0] stat_active;
  logic                                idle;
  logic     [      AXI_ID_W-1:0]       awid;
  addr_t                               awaddr;
  logic     [     AXI_LEN_W-1:0]       awlen;
  logic     [               2:0]       awsize;
  logic     [               1:0]       awburst;
  logic     [               3:0]       awcache;
  logic     [               2:0]       awprot;
  logic                                awvalid;
  beat_t                               wdata;
  strb_t                               wstrb;
  logic                                wlast;
  logic                                wvalid;
  logic                                bready;
  logic     [      AXI_ID_W-1:0]       arid;
  addr_t                               araddr;
  logic     [     AXI_LEN_W-1:0]       arlen;
  logic     [               2:0]       arsize;
  logic     [               1:0]       arburst;
  logic     [               3:0]       arcache;
  logic     [               2:0]       arprot;
  logic                                arvalid;
  logic                                rready;

  sgr_mem_port u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .wr_req_valid_i (wr_req_valid_i),
    .wr_req_ready_o (wr_req_ready),
    .wr_req_i       (wr_req_i),
    .wr_data_i      (wr_data_i),
    .wr_strb_i      (wr_strb_i),
    .wr_data_pop_o  (wr_data_pop),
    .wr_done_o      (wr_done),
    .wr_err_o       (wr_err),
    .rd_req_valid_i (rd_req_valid_i),
    .rd_req_ready_o (rd_req_ready),
    .rd_req_i       (rd_req_i),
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
    .m_axi_awready_i(m_axi_awready_i),
    .m_axi_wdata_o  (wdata),
    .m_axi_wstrb_o  (wstrb),
    .m_axi_wlast_o  (wlast),
    .m_axi_wvalid_o (wvalid),
    .m_axi_wready_i (m_axi_wready_i),
    .m_axi_bid_i    (m_axi_bid_i),
    .m_axi_bresp_i  (m_axi_bresp_i),
    .m_axi_bvalid_i (m_axi_bvalid_i),
    .m_axi_bready_o (bready),
    .m_axi_arid_o   (arid),
    .m_axi_araddr_o (araddr),
    .m_axi_arlen_o  (arlen),
    .m_axi_arsize_o (arsize),
    .m_axi_arburst_o(arburst),
    .m_axi_arcache_o(arcache),
    .m_axi_arprot_o (arprot),
    .m_axi_arvalid_o(arvalid),
    .m_axi_arready_i(m_axi_arready_i),
    .m_axi_rid_i    (m_axi_rid_i),
    .m_axi_rdata_i  (m_axi_rdata_i),
    .m_axi_rresp_i  (m_axi_rresp_i),
    .m_axi_rlast_i  (m_axi_rlast_i),
    .m_axi_rvalid_i (m_axi_rvalid_i),
    .m_axi_rready_o (rready)
  );

  logic past_valid_q = 1'b0;
  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic b_fire;

  assign ar_fire = arvalid && m_axi_arready_i;
  assign r_fire  = m_axi_rvalid_i && rready;
  assign aw_fire = awvalid && m_axi_awready_i;
  assign b_fire  = m_axi_bvalid_i && bready;

  // READS ON THE BUS
  logic [NUM_TAGS-1:0] out_q;  // AR accepted, last R beat not yet
  logic [NUM_TAGS-1:0] client_q;
  logic [NUM_TAGS-1:0][AXI_LEN_W-1:0] left_q;  // R beats after the next one
  logic [NUM_TAGS-1:0] freeing_q;  // last R beat taken in the previous cycle

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
      freeing_q <= '0;
    end else begin
      freeing_q <= '0;
      if (r_fire) begin
        left_q[m_axi_rid_i] <= left_q[m_axi_rid_i] - 1'b1;
        if (m_axi_rlast_i) begin
          out_q[m_axi_rid_i] <= 1'b0;
          freeing_q[m_axi_rid_i] <= 1'b1;
        end
      end
      if (ar_fire) begin
        out_q[arid] <= 1'b1;
        client_q[arid] <= u_dut.ar_client_q;
        left_q[arid] <= arlen;
      end
    end
  end

  // RESPONSES TO CLIENTS
  logic [1:0] resp_due_q;  // R beats taken one and two cycles ago
  logic [1:0] resp_client_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_due_q <= '0;
    end else begin
      resp_due_q <= {resp_due_q[0], r_fire};
      resp_client_q <= {resp_client_q[0], client_q[m_axi_rid_i]};
    end
  end

  // TAGS HELD PER CLIENT
  logic [NUM_RD_CLIENTS-1:0][COUNT_W-1:0] held;

  always_comb begin
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      held[c] = COUNT_W'(arvalid && u_dut.ar_client_q == c[0]);
      for (int t = 0; t < NUM_TAGS; t++) begin
        held[c] = held[c] + COUNT_W'((out_q[t] || freeing_q[t]) && client_q[t] == c[0]);
      end
    end
  end

  // B RESPONSES NOT YET REPORTED
  logic [NUM_WR_CLIENTS-1:0][COUNT_W-1:0] unreported_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unreported_q <= '0;
    end else begin
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        unreported_q[c] <= unreported_q[c] + COUNT_W'(b_fire && m_axi_bid_i == AXI_ID_W'(c))
            - COUNT_W'(wr_done[c]);
      end
    end
  end

  // WRITES ON THE BUS
  logic [NUM_WR_CLIENTS-1:0][COUNT_W-1:0] writes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q <= '0;
    end else begin
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        writes_q[c] <= writes_q[c] + COUNT_W'(aw_fire && awid == AXI_ID_W'(c))
            - COUNT_W'(b_fire && m_axi_bid_i == AXI_ID_W'(c));
      end
    end
  end

  // WRITE COMPLETIONS IN REQUEST ORDER
  // One request of one client is picked. B responses of one ID come back in
  // AW order, so the picked request is complete once its ID has had as many
  // B responses as the pieces of the client's requests up to the picked one.
  logic [        1:0] pick_client_q;
  logic               picked_q;
  logic [COUNT_W-1:0] requests_q;
  logic [COUNT_W-1:0] pieces_q;
  logic [COUNT_W-1:0] responses_q;
  logic [COUNT_W-1:0] dones_q;
  logic [COUNT_W-1:0] pick_done_q;  // completions before the picked one
  logic [COUNT_W-1:0] pick_pieces_q;  // pieces up to the picked request
  logic [COUNT_W-1:0] pieces_next;
  logic               pick_fire;

  assign pick_fire = wr_req_valid_i[pick_client_i] && wr_req_ready[pick_client_i];
  assign pieces_next = pieces_q + COUNT_W'(1)
      + COUNT_W'({1'b0, wr_req_i[pick_client_i].addr[PAGE_LSB-1:BEAT_LSB]}
                 + 8'(wr_req_i[pick_client_i].len) >= 8'd128);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picked_q <= 1'b0;
      requests_q <= '0;
      pieces_q <= '0;
      responses_q <= '0;
      dones_q <= '0;
      pick_done_q <= '0;
      pick_pieces_q <= '0;
    end else begin
      if (pick_fire) begin
        requests_q <= requests_q + 1'b1;
        pieces_q   <= pieces_next;
        if (pick_now_i && !picked_q) begin
          picked_q <= 1'b1;
          pick_done_q <= requests_q;
          pick_pieces_q <= pieces_next;
        end
      end
      if (b_fire && m_axi_bid_i == AXI_ID_W'(pick_client_i)) begin
        responses_q <= responses_q + 1'b1;
      end
      if (wr_done[pick_client_i]) begin
        dones_q <= dones_q + 1'b1;
      end
    end
  end

  // PREVIOUS CYCLE
  logic [NUM_WR_CLIENTS-1:0] wr_wait_q;
  wr_req_t [NUM_WR_CLIENTS-1:0] wr_req_q;
  logic [NUM_RD_CLIENTS-1:0] rd_wait_q;
  rd_req_t [NUM_RD_CLIENTS-1:0] rd_req_q;
  logic r_wait_q;
  logic [AXI_ID_W-1:0] rid_q;
  logic rlast_q;
  logic [1:0] rresp_q;
  logic b_wait_q;
  logic [AXI_ID_W-1:0] bid_q;
  logic [1:0] bresp_q;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
    wr_wait_q <= wr_req_valid_i & ~wr_req_ready;
    wr_req_q <= wr_req_i;
    rd_wait_q <= rd_req_valid_i & ~rd_req_ready;
    rd_req_q <= rd_req_i;
    r_wait_q <= m_axi_rvalid_i && !rready;
    rid_q <= m_axi_rid_i;
    rlast_q <= m_axi_rlast_i;
    rresp_q <= m_axi_rresp_i;
    b_wait_q <= m_axi_bvalid_i && !bready;
    bid_q <= m_axi_bid_i;
    bresp_q <= m_axi_bresp_i;
  end

  // ENVIRONMENT
  always_ff @(posedge clk_i) begin
    pick_client_q <= pick_client_i;
  end

  always_comb begin
    assume (rst_ni == past_valid_q);
    assume (pick_client_i < 2'(NUM_WR_CLIENTS));
    if (past_valid_q) begin
      assume (pick_client_i == pick_client_q);
    end
    if (rst_ni) begin
`ifndef FV_TAG_TASK
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        if (wr_req_valid_i[c]) begin
          assume (wr_req_i[c].addr[BEAT_LSB-1:0] == '0);
        end
        if (wr_wait_q[c]) begin
          assume (wr_req_valid_i[c] && wr_req_i[c] == wr_req_q[c]);
        end
      end
`endif
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        if (rd_req_valid_i[c]) begin
          assume (rd_req_i[c].addr[BEAT_LSB-1:0] == '0);
        end
        if (rd_wait_q[c]) begin
          assume (rd_req_valid_i[c] && rd_req_i[c] == rd_req_q[c]);
        end
      end
`ifndef FV_WRITE_TASK
      if (m_axi_rvalid_i) begin
        assume (out_q[m_axi_rid_i]);
        assume (m_axi_rlast_i == (left_q[m_axi_rid_i] == '0));
      end
      if (r_wait_q) begin
        assume (m_axi_rvalid_i && m_axi_rid_i == rid_q && m_axi_rlast_i == rlast_q);
        assume (m_axi_rresp_i == rresp_q);
      end
`endif
`ifndef FV_TAG_TASK
      if (m_axi_bvalid_i) begin
        assume (m_axi_bid_i < AXI_ID_W'(NUM_WR_CLIENTS));
        assume (writes_q[m_axi_bid_i[1:0]] != '0);
      end
      if (b_wait_q) begin
        assume (m_axi_bvalid_i && m_axi_bid_i == bid_q && m_axi_bresp_i == bresp_q);
      end
`endif
    end
  end

  // PROPERTIES
`ifndef FV_WRITE_TASK
  always_comb begin
    if (rst_ni && past_valid_q) begin
      if (arvalid) begin
        assert (!out_q[arid] && !freeing_q[arid]);
        assert ({1'b0, araddr[PAGE_LSB-1:BEAT_LSB]} + arlen < 8'd128);
        assert (32'(arlen) < MAX_BURST);
      end
      assert (32'(held[RD_DOPPLER]) <= DOPPLER_TAGS);
      assert (32'(held[RD_ANGLE]) <= ANGLE_TAGS);
      assert (rd_resp_valid == (resp_due_q[1] ? NUM_RD_CLIENTS'(1) << resp_client_q[1] : '0));
      assert (u_dut.tag_busy_q == (out_q | freeing_q | (arvalid ? NUM_TAGS'(1) << arid : '0)));
    end
  end

`endif
`ifndef FV_TAG_TASK
`ifndef FV_ORDER_TASK
  always_comb begin
    if (rst_ni && past_valid_q) begin
      if (awvalid) begin
        assert ({1'b0, awaddr[PAGE_LSB-1:BEAT_LSB]} + awlen < 8'd128);
        assert (32'(awlen) < MAX_BURST);
      end
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        if (wr_done[c]) begin
          assert (unreported_q[c] != '0);
        end
      end
    end
  end

`else
  always_comb begin
    if (rst_ni && past_valid_q && wr_done[pick_client_i]) begin
      assert (dones_q != requests_q);
      if (picked_q && dones_q == pick_done_q) begin
        assert (responses_q >= pick_pieces_q);
      end
    end
  end

`endif
`endif

  // REACHABILITY
`ifndef FV_TAG_TASK
  always_comb begin
    if (rst_ni && past_valid_q) begin
      cover (ar_fire && u_dut.rs_valid_q && u_dut.rs_cut_q.split);
      cover (aw_fire && awaddr[PAGE_LSB-1:0] == '0 && awlen != '0);
      cover (rd_resp_valid[RD_ANGLE] && resp_due_q[0]);
      cover (ar_fire && arid == AXI_ID_W'(2));
      cover (32'(held[RD_ANGLE]) == ANGLE_TAGS);
      cover (picked_q && wr_done[pick_client_i] && dones_q == pick_done_q);
    end
  end

`else
  // A split read request takes three cycles to pass the split stage, and a
  // request waits a cycle in its client's slice, which takes none in the
  // first cycle after reset. The Doppler limit is therefore reached no sooner
  // than step 39. The write side has no path into the read side and runs
  // without its environment here.
  always_comb begin
    if (rst_ni && past_valid_q) begin
      cover (32'(held[RD_DOPPLER]) == DOPPLER_TAGS);
    end
  end
`endif

`ifndef FV_WRITE_TASK
  // HELPER INVARIANTS
  // Internal invariants, checked alongside the properties. They are what an
  // induction proof needs, which the solvers did not close in ten minutes.
  logic [NUM_RD_CLIENTS-1:0][COUNT_W-1:0] queued;  // pieces granted and not yet on AR

  always_comb begin
    queued = '0;
    if (u_dut.rs_valid_q) begin
      queued[u_dut.rs_client_q] = u_dut.rs_cut_q.split ? COUNT_W'(2) : COUNT_W'(1);
    end
  end

  always_comb begin
    if (rst_ni && past_valid_q) begin
      assert ((out_q & freeing_q) == '0);
      assert (resp_due_q[0] == u_dut.r_valid_q);
      assert (!(|freeing_q) || (u_dut.r_valid_q && u_dut.r_last_q));
      assert (freeing_q == '0 || freeing_q == NUM_TAGS'(1) << u_dut.r_tag_q);
      if (u_dut.r_valid_q) begin
        assert (out_q[u_dut.r_tag_q] || freeing_q[u_dut.r_tag_q]);
        assert (u_dut.r_last_q == freeing_q[u_dut.r_tag_q]);
        assert (resp_client_q[0] == client_q[u_dut.r_tag_q]);
      end
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        assert (COUNT_W'(u_dut.reserved_q[c]) == held[c] + queued[c]);
      end
      assert (32'(u_dut.reserved_q[RD_DOPPLER]) <= DOPPLER_TAGS);
      assert (32'(u_dut.reserved_q[RD_ANGLE]) <= ANGLE_TAGS);
      if (arvalid) begin
        assert (u_dut.tag_client_q[arid] == u_dut.ar_client_q);
        assert (u_dut.tag_left_q[arid] == BURST_LEN_W'(arlen));
      end
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (out_q[t] || freeing_q[t]) begin
          assert (u_dut.tag_client_q[t] == client_q[t]);
        end
        if (out_q[t]) begin
          assert (left_q[t] < AXI_LEN_W'(MAX_BURST));
          assert (u_dut.tag_left_q[t] == BURST_LEN_W'(left_q[t])
                  + BURST_LEN_W'(u_dut.r_valid_q && u_dut.r_tag_q == t[4:0]));
        end
      end
      if (u_dut.rs_valid_q) begin
        assert ({1'b0, u_dut.rs_cut_q.addr[PAGE_LSB-1:BEAT_LSB]} + u_dut.rs_cut_q.len < 8'd128);
        if (u_dut.rs_cut_q.split) begin
          assert (u_dut.rs_cut_q.next_addr[PAGE_LSB-1:0] == '0);
        end
      end
    end
  end

`endif
`ifndef FV_TAG_TASK
`ifndef FV_ORDER_TASK
  always_comb begin
    if (rst_ni && past_valid_q) begin
      if (u_dut.ws_valid_q) begin
        assert ({1'b0, u_dut.ws_cut_q.addr[PAGE_LSB-1:BEAT_LSB]} + u_dut.ws_cut_q.len < 8'd128);
        if (u_dut.ws_cut_q.split) begin
          assert (u_dut.ws_cut_q.next_addr[PAGE_LSB-1:0] == '0);
        end
      end
    end
  end

`endif
`endif

endmodule
