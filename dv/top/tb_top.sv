module tb_top;
  import sgr_pkg::*;
  import sgr_tb_pkg::*;

  // REGISTER MAP
  localparam logic [15:0] REG_ID = 16'h000;
  localparam logic [15:0] REG_BUILD = 16'h004;
  localparam logic [15:0] REG_CTRL = 16'h008;
  localparam logic [15:0] REG_STATUS = 16'h00c;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h010;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h014;
  localparam logic [15:0] REG_ERR_STATUS = 16'h018;
  localparam logic [15:0] REG_FRAME_NUM = 16'h01c;
  localparam logic [15:0] REG_FRAMES_DONE = 16'h020;
  localparam logic [15:0] REG_FRAMES_DROPPED = 16'h024;
  localparam logic [15:0] REG_FRAMES_ABORTED = 16'h028;
  localparam logic [15:0] REG_LAST_DONE = 16'h02c;
  localparam logic [15:0] REG_RING_WR_PTR = 16'h030;
  localparam logic [15:0] REG_RING_RD_PTR = 16'h034;
  localparam logic [15:0] REG_AXI_ERR_COUNT = 16'h038;
  localparam logic [15:0] REG_DROPPED_BEATS = 16'h048;
  localparam logic [15:0] REG_EXCESS_CHIRPS = 16'h04c;
  localparam logic [15:0] REG_CUBE0_BASE = 16'h050;
  localparam logic [15:0] REG_CUBE1_BASE = 16'h058;
  localparam logic [15:0] REG_CUBE_SIZE = 16'h060;
  localparam logic [15:0] REG_POWER0_BASE = 16'h064;
  localparam logic [15:0] REG_POWER1_BASE = 16'h06c;
  localparam logic [15:0] REG_POWER_SIZE = 16'h074;
  localparam logic [15:0] REG_RING_BASE = 16'h078;
  localparam logic [15:0] REG_RING_SIZE = 16'h080;
  localparam logic [15:0] REG_PROFILE = 16'h100;
  localparam logic [15:0] REG_COMMITTED = 16'h180;
  localparam logic [15:0] REG_ADC_SAT = 16'h300;
  localparam logic [15:0] TABLE_RANGE_WINDOW = 16'h4000;
  localparam logic [15:0] TABLE_DOPPLER_WINDOW = 16'h6000;
  localparam logic [15:0] TABLE_CALIBRATION = 16'h6800;
  localparam logic [15:0] TABLE_CHANNEL_MAP = 16'h7000;

  localparam logic [31:0] ID_VALUE = {16'h5352, 8'd1, 8'd2};  // release 1.2
  localparam logic [31:0] CTRL_ENABLE = 32'h1;
  localparam logic [31:0] CTRL_COMMIT = 32'h2;
  localparam int unsigned IRQ_FRAME_DONE = 0;
  localparam int unsigned IRQ_FRAME_DROPPED = 1;
  localparam int unsigned IRQ_ERROR = 2;
  localparam logic [15:0] REG_MEM_COUNTERS = 16'h200;
  localparam logic [15:0] REG_MEM_STAT_CTRL = 16'h084;
  localparam int unsigned CLIENT_CUBE = 0;
  localparam int unsigned CLIENT_DOPPLER_READ = 3;
  localparam int unsigned NUM_AXI_IDS = 1 << AXI_ID_W;
  localparam real CLOCK_MHZ = 360.0;
  localparam real LATENCY_LIMIT_MS = 15.0;
  localparam real CUBE_WRITE_MIN_PERCENT = 70.0;
  localparam real PLANE_READ_MIN_PERCENT = 80.0;

  // DRAM REGIONS
  localparam addr_t CUBE_BASE[2] = '{40'h01_0000_0000, 40'h01_0400_0000};
  localparam addr_t POWER_BASE[2] = '{40'h01_0800_0000, 40'h01_0810_0000};
  localparam addr_t RING_BASE = 40'h01_0900_0000;
  localparam logic [31:0] CUBE_SIZE = 32'h0400_0000;
  localparam logic [31:0] POWER_SIZE = 32'h0010_0000;
  localparam logic [31:0] RING_SIZE = 32'h0002_1000;

  // CLOCK AND RESETS
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic mem_rst_n = 1'b1;

  // Both resets fall before the first clock edge, so the asynchronous reset acts on the random
  // power-up state rather than on a clock edge.
  initial begin
    #1;
    rst_n = 1'b0;
    mem_rst_n = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  longint unsigned cycle = 0;
  longint unsigned max_cycles = 6_000_000;
  always @(posedge clk) begin
    cycle++;
    if (cycle >= max_cycles) begin
      $display("tb_top: frames done %0d, beats sent %0d", frames_total, beats_recorded);
      $fflush();
      $fatal(1, "TEST FAILED watchdog: %0d cycles", cycle);
    end
  end

  // DUT SIGNALS
  logic  [ NUM_PORTS-1:0]                  tvalid;
  logic  [ NUM_PORTS-1:0]                  tready;
  logic  [ NUM_PORTS-1:0][AXIS_DATA_W-1:0] tdata;
  logic  [ NUM_PORTS-1:0][AXIS_USER_W-1:0] tuser;
  logic  [ NUM_PORTS-1:0]                  tlast;

  logic  [  AXI_ID_W-1:0]                  awid;
  logic  [AXI_ADDR_W-1:0]                  awaddr;
  logic  [ AXI_LEN_W-1:0]                  awlen;
  logic  [           2:0]                  awsize;
  logic  [           1:0]                  awburst;
  logic  [           3:0]                  awcache;
  logic  [           2:0]                  awprot;
  logic                                    awvalid;
  logic                                    awready;
  beat_t                                   wdata;
  strb_t                                   wstrb;
  logic                                    wlast;
  logic                                    wvalid;
  logic                                    wready;
  logic  [  AXI_ID_W-1:0]                  bid;
  logic  [           1:0]                  bresp;
  logic                                    bvalid;
  logic                                    bready;
  logic  [  AXI_ID_W-1:0]                  arid;
  logic  [AXI_ADDR_W-1:0]                  araddr;
  logic  [ AXI_LEN_W-1:0]                  arlen;
  logic  [           2:0]                  arsize;
  logic  [           1:0]                  arburst;
  logic  [           3:0]                  arcache;
  logic  [           2:0]                  arprot;
  logic                                    arvalid;
  logic                                    arready;
  logic  [  AXI_ID_W-1:0]                  rid;
  beat_t                                   rdata;
  logic  [           1:0]                  rresp;
  logic                                    rlast;
  logic                                    rvalid;
  logic                                    rready;

  logic                                    psel;
  logic                                    penable;
  logic                                    pwrite;
  logic  [APB_ADDR_W-1:0]                  paddr;
  logic  [APB_DATA_W-1:0]                  pwdata;
  logic  [           3:0]                  pstrb;
  logic  [           2:0]                  pprot;
  logic  [APB_DATA_W-1:0]                  prdata;
  logic                                    pready;
  logic                                    pslverr;
  logic                                    irq;

  // DESIGN
  sgr_top u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .s_axis_tvalid_i(tvalid),
    .s_axis_tready_o(tready),
    .s_axis_tdata_i (tdata),
    .s_axis_tuser_i (tuser),
    .s_axis_tlast_i (tlast),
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
    .m_axi_rready_o (rready),
    .psel_i         (psel),
    .penable_i      (penable),
    .pwrite_i       (pwrite),
    .paddr_i        (paddr),
    .pwdata_i       (pwdata),
    .pstrb_i        (pstrb),
    .pprot_i        (pprot),
    .prdata_o       (prdata),
    .pready_o       (pready),
    .pslverr_o      (pslverr),
    .irq_o          (irq)
  );

  // MEMORY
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
    .rst_ni         (mem_rst_n),
    .s_axi_awid_i   (awid),
    .s_axi_awaddr_i (awaddr),
    .s_axi_awlen_i  (awlen),
    .s_axi_awsize_i (awsize),
    .s_axi_awburst_i(awburst),
    .s_axi_awcache_i(awcache),
    .s_axi_awprot_i (awprot),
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

  // REGISTER HOST
  sgr_apb_host #(
    .TIMEOUT(2000)
  ) u_apb (
    .clk_i    (clk),
    .psel_o   (psel),
    .penable_o(penable),
    .pwrite_o (pwrite),
    .paddr_o  (paddr),
    .pwdata_o (pwdata),
    .pstrb_o  (pstrb),
    .pprot_o  (pprot),
    .prdata_i (prdata),
    .pready_i (pready),
    .pslverr_i(pslverr)
  );

  // TRANSCEIVERS
  // Each port waits for the next frame command and takes its timing and faults from the arrays
  // below.
  int unsigned frame_command = 0;
  int unsigned beat_command = 0;
  int          command_frame;
  int          command_chirps;
  int unsigned ports_done = 0;
  int unsigned beat_interval = 4;
  int unsigned chirp_period = 1200;
  int unsigned stream_stall_percent = 0;
  int unsigned stream_stall_max = 0;
  int unsigned port_skew           [NUM_PORTS];
  bit          port_absent         [NUM_PORTS];  // sends nothing of the next frame command
  int unsigned fault_drop_tail     [NUM_PORTS] [int];
  bit          fault_drop_tlast    [NUM_PORTS] [int];
  int unsigned fault_slot          [NUM_PORTS] [int];
  int unsigned fault_extra         [NUM_PORTS] [int];
  bit          fault_restart       [NUM_PORTS] [int];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_xcvr
    sgr_xcvr_model #(
      .PORT(p),
      .SEED(5)
    ) u_xcvr (
      .clk_i          (clk),
      .m_axis_tvalid_o(tvalid[p]),
      .m_axis_tready_i(tready[p]),
      .m_axis_tdata_o (tdata[p]),
      .m_axis_tuser_o (tuser[p]),
      .m_axis_tlast_o (tlast[p])
    );

    initial begin
      int unsigned seen = 0;
      port_skew[p] = 0;
      forever begin
        wait (frame_command > seen);
        seen = frame_command;
        if (port_absent[p]) begin
          ports_done++;
          continue;
        end
        u_xcvr.scene = scene;
        u_xcvr.beat_interval = beat_interval;
        u_xcvr.chirp_period = chirp_period;
        u_xcvr.skew = port_skew[p];
        u_xcvr.stall_percent = stream_stall_percent;
        u_xcvr.stall_max = stream_stall_max;
        u_xcvr.drop_tail = fault_drop_tail[p];
        u_xcvr.drop_tlast = fault_drop_tlast[p];
        u_xcvr.slot_value = fault_slot[p];
        u_xcvr.extra_beats = fault_extra[p];
        u_xcvr.restart = fault_restart[p];
        u_xcvr.ddm = committed[PROFILE_MIMO][0];
        u_xcvr.ddm_bands = committed[PROFILE_MIMO][6:4];
        u_xcvr.tx_enable = committed[PROFILE_MIMO][16+:NUM_TX];
        for (int k = 0; k < NUM_TX; k++) u_xcvr.tx_band[k] = tx_band_of(committed, k);
        u_xcvr.send_frame(command_frame, committed[0][3:0], committed[0][7:4], command_chirps);
        ports_done++;
      end
    end

    initial begin
      int unsigned seen = 0;
      forever begin
        wait (beat_command > seen);
        seen = beat_command;
        u_xcvr.send_beat(6'b000011, 1'b0, '0);
      end
    end
  end

  // TEST STATE
  string out_dir = ".";
  string scenario = "e2e";
  sgr_scene scene;
  int beats_fd;
  int regs_fd;
  int events_fd;
  int unsigned errors = 0;
  int unsigned beats_recorded = 0;
  int unsigned beats_lost = 0;
  int unsigned frames_seen = 0;  // frame-done events handled since the last reset
  int unsigned frames_total = 0;
  int unsigned segment = 0;  // resets of the block so far
  int unsigned chunk = 0;
  logic [31:0] ring_read = 0;  // RING_RD_PTR as software holds it
  typedef struct {
    int unsigned slot;
    int unsigned beats;
  } cube_run_t;
  cube_run_t cube_runs[$];  // cube writes of one frame each, in write order
  bit run_bursts[addr_t];  // burst addresses of the last run
  int last_done = -1;
  bit apb_locked = 1'b0;
  bit handler_enable = 1'b0;
  bit handler_busy = 1'b0;
  bit enabled = 1'b0;
  int unsigned requests = 0;  // frame requests the stream has made since the last reset
  int unsigned refusals = 0;  // of those, made while ENABLE was clear or marked by refuse_next
  bit refuse_next = 1'b0;  // the next request finds no free slot
  bit drop_race = 1'b0;  // a scenario checks the counts of the refusal it races
  int unsigned dropped_interrupts = 0;
  int unsigned granted = 0;  // frame numbers handed out since the last reset
  logic [31:0] frame_shape[int];  // committed profile word 0 of each frame number
  logic [31:0] frame_mimo[int];  // and its MIMO word
  int aborted[int];  // frames the test expects the block to abort
  bit streaming = 1'b0;  // a frame command is being sent
  longint unsigned last_beat_cycle[int];  // last accepted beat of each frame sent
  longint unsigned done_cycle[int];  // B response of the header of each finished frame
  longint unsigned ring_b_cycle = 0;  // last B response on the point-cloud ID
  logic [31:0] error_irq_bits = 0;  // ERR_STATUS as read on every ERROR interrupt

  // PROFILE
  localparam int unsigned PROFILE_WORDS = 16;
  localparam int unsigned PROFILE_COMPRESS_BIT = 8;  // of word 0
  localparam int unsigned PROFILE_MIMO = 13;
  localparam int unsigned PROFILE_BAND0 = 14;
  logic [31:0] staged[PROFILE_WORDS];
  logic [31:0] committed[PROFILE_WORDS];
  bit duplicate_map = 1'b0;
  logic [31:0] ring_size = RING_SIZE;
  int unsigned drain_delay = 0;  // cycles software waits before it moves RING_RD_PTR
  bit ring_full_seen = 1'b0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("%0t tb_top ERROR %s", $time, message);
    if (errors == 20) $display("tb_top: further errors are counted only");
    $fflush();
  endfunction

  // STREAM RECORDER
  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (tvalid[p] && !tready[p] && rst_n) beats_lost++;
      if (tvalid[p] && tready[p] && beats_fd != 0) begin
        $fwrite(beats_fd, "%10d %0d %02h %0d %032h\n", 32'(cycle), p, tuser[p], tlast[p], tdata[p]);
        beats_recorded++;
        if (streaming) last_beat_cycle[command_frame] = cycle;
      end
    end
  end

  // CUBE SLOT TRACKER
  // Every frame writes each burst of its cube once, so a change of slot or a burst address seen
  // again starts the next frame's run. An aborted frame leaves a short run or none.
  always @(posedge clk) begin
    if (awvalid && awready && awid == AXI_ID_W'(WR_CUBE)) begin
      automatic int unsigned slot = (awaddr >= CUBE_BASE[1]) ? 1 : 0;
      if (awaddr < CUBE_BASE[0] || awaddr >= CUBE_BASE[1] + addr_t'(CUBE_SIZE)) begin
        fail($sformatf("cube write at %h outside both cube regions", awaddr));
      end else begin
        if (cube_runs.size() == 0 || cube_runs[$].slot != slot || run_bursts.exists(awaddr)) begin
          cube_runs.push_back('{slot: slot, beats: 0});
          run_bursts.delete();
        end
        run_bursts[awaddr] = 1'b1;
        cube_runs[$].beats += int'(awlen) + 1;
      end
    end
  end

  // A compressed frame keeps two bytes a sample in its cube
  function automatic int unsigned sample_bytes(int frame);
    return (frame_shape.exists(frame) && frame_shape[frame][PROFILE_COMPRESS_BIT]) ? 2 : 4;
  endfunction

  function automatic bit frame_ddm(int frame);
    return frame_mimo.exists(frame) && frame_mimo[frame][0];
  endfunction

  // Channels of one loop in the cube, NUM_RX in a DDM frame
  function automatic int unsigned loop_channels(int frame);
    return frame_ddm(frame) ? NUM_RX : NUM_VCH;
  endfunction

  // Power map row, L cells or F = L / M in a DDM frame
  function automatic int unsigned power_row_log2(int frame);
    logic [31:0] shape = frame_shape.exists(frame) ? frame_shape[frame] : 32'h57;
    return frame_ddm(frame) ? shape[7:4] - frame_mimo[frame][6:4] : shape[7:4];
  endfunction

  function automatic int unsigned cube_beats(int frame);
    logic [31:0] shape = frame_shape.exists(frame) ? frame_shape[frame] : 32'h57;
    return (((loop_channels(frame) * sample_bytes(frame)) << shape[7:4]) << shape[3:0]) / 32;
  endfunction

  function automatic int unsigned tx_band_of(logic [31:0] profile[PROFILE_WORDS], int unsigned k);
    return (k < 8) ? profile[PROFILE_BAND0][4*k+:4] : profile[PROFILE_BAND0+1][4*(k-8)+:4];
  endfunction

  function automatic int unsigned frame_slot(int frame);
    int unsigned run = 0;
    for (int f = 0; f <= frame; f++) begin
      if (aborted.exists(f)) begin
        if (run < cube_runs.size() && cube_runs[run].beats < cube_beats(f)) run++;
      end else if (f == frame) begin
        return (run < cube_runs.size()) ? cube_runs[run].slot : frame % 2;
      end else begin
        run++;
      end
    end
    return frame % 2;
  endfunction

  // AXI MASTER RULES
  int unsigned aw_accepted = 0;
  int unsigned aw_presented = 0;
  bit          aw_waiting = 1'b0;
  int unsigned w_bursts = 0;
  int unsigned b_received = 0;
  int unsigned sync_edges = 0;  // rising edges since rst_ni rose
  // AWIDs of bursts whose data has not finished, taken when AWVALID first rises: W may run
  // ahead of AWREADY, so a burst's data can finish before its address is accepted
  logic [AXI_ID_W-1:0] aw_order[$];
  always @(posedge clk) begin
    sync_edges = rst_n ? sync_edges + 1 : 0;
    if (sync_edges > 2) begin
      if (awvalid && (awcache !== 4'b0011 || awprot !== 3'b000 || awburst !== 2'b01 ||
                      awsize !== 3'd5)) begin
        fail($sformatf(
             "AW attributes cache %b prot %b burst %b size %0d", awcache, awprot, awburst, awsize));
      end
      if (arvalid && (arcache !== 4'b0011 || arprot !== 3'b000 || arburst !== 2'b01 ||
                      arsize !== 3'd5)) begin
        fail($sformatf(
             "AR attributes cache %b prot %b burst %b size %0d", arcache, arprot, arburst, arsize));
      end
      if (rready !== 1'b1) fail("RREADY low out of reset");
      // W may follow AWVALID from the next cycle on, without waiting for AWREADY
      if (wvalid && w_bursts >= aw_presented) begin
        fail($sformatf("W valid before its AWVALID (AWVALID %b AWREADY %b WREADY %b)", awvalid,
                       awready, wready));
      end
      if (awvalid && !aw_waiting) begin
        aw_presented++;
        aw_order.push_back(awid);
      end
      aw_waiting = awvalid && !awready;
      if (awvalid && awready) aw_accepted++;
      // The cube bursts of an aborted frame that the memory port had already accepted go out with
      // no strobes
      if (wvalid && wready && awid_of_w() != AXI_ID_W'(WR_PCLOUD) && wstrb !== '1 &&
          !(awid_of_w() == AXI_ID_W'(WR_CUBE) && wstrb === '0)) begin
        fail($sformatf("partial WSTRB %h outside ring writes", wstrb));
      end
      if (wvalid && wready && wlast) begin
        w_bursts++;
        if (aw_order.size() > 0) void'(aw_order.pop_front());
      end
      if (bvalid && bready) b_received++;
      if (bvalid && bready && bid == AXI_ID_W'(WR_PCLOUD)) ring_b_cycle = cycle;
      if (aw_accepted - b_received > MAX_WRITES) begin
        fail($sformatf("%0d write bursts outstanding", aw_accepted - b_received));
      end
    end else begin
      aw_accepted = 0;
      aw_presented = 0;
      aw_waiting = 1'b0;
      w_bursts = 0;
      b_received = 0;
      aw_order.delete();
    end
  end

  function automatic logic [AXI_ID_W-1:0] awid_of_w();
    return (aw_order.size() > 0) ? aw_order[0] : awid;
  endfunction

  // REGISTER ACCESS
  task automatic lock();
    while (apb_locked) @(negedge clk);
    apb_locked = 1'b1;
  endtask

  task automatic unlock();
    apb_locked = 1'b0;
  endtask

  // Every access runs in the one process below and callers only post it. Verilator inlines a task
  // at each call site, and the host task inlined at some 400 calls made the main process too large
  // to compile in reasonable time.
  logic [15:0] apb_addr;
  logic [31:0] apb_wdata;
  logic [31:0] apb_rdata;
  bit          apb_write;
  bit          apb_expect_error;
  int unsigned apb_posted = 0;
  int unsigned apb_served = 0;

  initial begin
    forever begin
      wait (apb_posted != apb_served);
      if (apb_write) begin
        u_apb.write(apb_addr, apb_wdata, apb_expect_error);
        if (!apb_expect_error) $fwrite(regs_fd, "%04h %08h\n", apb_addr, apb_wdata);
      end else begin
        u_apb.read(apb_addr, apb_rdata, apb_expect_error);
      end
      check_wait_states(apb_addr, apb_write);
      apb_served++;
    end
  end

  task automatic reg_access(logic [15:0] addr, bit write, logic [31:0] wdata, bit expect_error,
                            output logic [31:0] rdata);
    lock();
    apb_addr = addr;
    apb_write = write;
    apb_wdata = wdata;
    apb_expect_error = expect_error;
    apb_posted++;
    wait (apb_served == apb_posted);
    rdata = apb_rdata;
    unlock();
  endtask

  task automatic reg_write(logic [15:0] addr, logic [31:0] data, bit expect_error = 1'b0);
    logic [31:0] unused;
    reg_access(addr, 1'b1, data, expect_error, unused);
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] data, input bit expect_error = 1'b0);
    reg_access(addr, 1'b0, '0, expect_error, data);
  endtask

  // An access takes its setup and one access cycle, a table read one more.
  function automatic void check_wait_states(logic [15:0] addr, bit write);
    int unsigned expected = (!write && addr >= TABLE_RANGE_WINDOW) ? 1 : 0;
    if (u_apb.wait_states != expected) begin
      fail($sformatf("%s at %h took %0d wait states, expected %0d", write ? "write" : "read", addr,
                     u_apb.wait_states, expected));
    end
  endfunction

  task automatic reg_expect(logic [15:0] addr, logic [31:0] expected, string name);
    logic [31:0] data;
    reg_read(addr, data);
    if (data !== expected) fail($sformatf("%s reads %h, expected %h", name, data, expected));
  endtask

  task automatic write_base(logic [15:0] addr, addr_t base);
    reg_write(addr, base[31:0]);
    reg_write(addr + 16'h4, 32'(base[AXI_ADDR_W-1:32]));
  endtask

  // PROFILE AND TABLES
  task automatic program_regions();
    write_base(REG_CUBE0_BASE, CUBE_BASE[0]);
    write_base(REG_CUBE1_BASE, CUBE_BASE[1]);
    reg_write(REG_CUBE_SIZE, CUBE_SIZE);
    write_base(REG_POWER0_BASE, POWER_BASE[0]);
    write_base(REG_POWER1_BASE, POWER_BASE[1]);
    reg_write(REG_POWER_SIZE, POWER_SIZE);
    write_base(REG_RING_BASE, RING_BASE);
    reg_write(REG_RING_SIZE, ring_size);
  endtask

  function automatic void default_profile();
    staged[0] = 32'h57;  // n_log2 7, l_log2 5
    staged[1] = 32'h0f;  // range_scale, first four stages
    staged[2] = 32'h03;  // doppler_scale, first two stages
    staged[3] = 32'h3f | 32'hf << 8 | 32'd2 << 16;  // az_scale, el_scale, peak_ratio_shift
    staged[4] = 32'd5;  // power_shift
    staged[5] = 32'h1 | 32'd2 << 8 | 32'd4 << 16 | 32'd2 << 24;  // Doppler CA, gd 2, td 4, gr 2
    staged[6] = 32'd8 | 32'd12 << 8;  // tr 8, os_k 12
    staged[7] = 32'd320 | 32'd256 << 16;  // alpha_d, alpha_r
    for (int k = 8; k < PROFILE_WORDS; k++) staged[k] = '0;
  endfunction

  task automatic program_profile();
    for (int k = 0; k < PROFILE_WORDS; k++) reg_write(REG_PROFILE + 16'(4 * k), staged[k]);
    reg_write(REG_CTRL, enabled ? (CTRL_ENABLE | CTRL_COMMIT) : CTRL_COMMIT);
    committed = staged;
    for (int k = 0; k < PROFILE_WORDS; k++) begin
      reg_expect(REG_COMMITTED + 16'(4 * k), committed[k], "committed profile");
    end
  endtask

  function automatic logic [31:0] hann(int unsigned k, int unsigned n);
    return 32'(int'($floor((0.5 - 0.5 * $cos(2.0 * PI * real'(k) / real'(n))) * 32768.0 + 0.5)));
  endfunction

  task automatic program_tables(int unsigned bank, int unsigned range_log2,
                                int unsigned loops_log2);
    for (int unsigned k = 0; k < (1 << range_log2); k++) begin
      reg_write(TABLE_RANGE_WINDOW + 16'(bank * 'h1000 + 4 * k), hann(k, 1 << range_log2));
    end
    for (int unsigned k = 0; k < (1 << loops_log2); k++) begin
      reg_write(TABLE_DOPPLER_WINDOW + 16'(bank * 'h400 + 4 * k), hann(k, 1 << loops_log2));
    end
    for (int unsigned v = 0; v < NUM_VCH; v++) begin
      automatic real angle = 0.05 * real'(v % 7);
      automatic logic [15:0] cal_i = 16'(int'($floor(16384.0 * $cos(angle) + 0.5)));
      automatic logic [15:0] cal_q = 16'(int'($floor(16384.0 * $sin(angle) + 0.5)));
      reg_write(TABLE_CALIBRATION + 16'(bank * 'h400 + 4 * v), {cal_q, cal_i});
      reg_write(TABLE_CHANNEL_MAP + 16'(bank * 'h400 + 4 * v), map_entry(v));
    end
    reg_expect(TABLE_RANGE_WINDOW + 16'(bank * 'h1000 + 4), hann(1, 1 << range_log2), "range window");
    reg_expect(TABLE_CHANNEL_MAP + 16'(bank * 'h400 + 4 * (NUM_VCH - 1)), map_entry(NUM_VCH - 1),
               "channel map");
  endtask

  // With duplicate_map, a few channels share a grid cell with a lower channel and one is unmapped,
  // so the scatter order decides the result.
  function automatic logic [31:0] map_entry(int unsigned v);
    int unsigned source = v;
    if (duplicate_map) begin
      if (v == 130) source = 40;
      if (v == NUM_VCH - 1) source = 5;
      if (v == 100) return 32'h0;
    end
    return 32'h8000 | 32'(array_row(source)) << 8 | 32'(array_column(source));
  endfunction

  task automatic enable();
    reg_write(REG_IRQ_ENABLE, 32'h7);
    reg_write(REG_CTRL, CTRL_ENABLE);
    enabled = 1'b1;
  endtask

  task automatic disable_block();
    reg_write(REG_CTRL, 32'h0);
    enabled = 1'b0;
  endtask

  // RESET
  // The block leaves reset on the second rising edge after rst_ni rises. The cycle after that
  // carries an APB read of ID and a frame-start beat on every port, which must be accepted and
  // then refused as a frame because ENABLE is clear after reset. Every port starts the refused
  // frame, so the next frame start on each port is a new request.
  task automatic leave_reset(bit with_memory, bit inject_beat = 1'b1);
    logic [31:0] id;
    @(negedge clk);
    rst_n = 1'b1;
    if (with_memory) mem_rst_n = 1'b1;
    for (int edge_count = 1; edge_count <= 2; edge_count++) begin
      @(posedge clk);
      if (tready !== '0)
        fail($sformatf("TREADY %b on rising edge %0d of the synchronizer", tready, edge_count));
    end
    u_mem.set_master_reset(1'b0);
    @(negedge clk);
    fork
      if (inject_beat) beat_command++;
      begin
        @(posedge clk);
        if (tready !== '1) fail($sformatf("TREADY %b in the first cycle after reset", tready));
      end
      reg_read(REG_ID, id);
    join
    if (id !== ID_VALUE) fail($sformatf("ID reads %h in the first access after reset", id));
    if (inject_beat) note_request();
    handler_enable = 1'b1;
  endtask

  // The checker answers each frame request as the block should, refusing those made while ENABLE
  // is clear.
  function automatic void note_request();
    $fwrite(events_fd, "profile %0d %0d", segment, requests);
    for (int k = 0; k < PROFILE_WORDS; k++) $fwrite(events_fd, " %08h", committed[k]);
    $fwrite(events_fd, "\n");
    if (!enabled || refuse_next) begin
      $fwrite(events_fd, "refuse %0d %0d\n", segment, requests);
      refusals++;
    end else begin
      frame_shape[granted] = committed[0];
      frame_mimo[granted] = committed[PROFILE_MIMO];
      granted++;
    end
    refuse_next = 1'b0;
    requests++;
  endfunction

  function automatic void expect_abort(int frame);
    aborted[frame] = 1;
    $fwrite(events_fd, "abort %0d %0d\n", segment, frame);
  endfunction

  // Taken between register accesses, so the handler never sees half an access.
  task automatic reset_block(bit with_memory, int unsigned cycles);
    handler_enable = 1'b0;
    wait (!handler_busy);
    lock();
    @(negedge clk);
    rst_n = 1'b0;
    if (with_memory) mem_rst_n = 1'b0;
    else u_mem.set_master_reset(1'b1);
    segment++;
    enabled  = 1'b0;
    requests = 0;
    granted  = 0;
    frame_shape.delete();
    frame_mimo.delete();
    aborted.delete();
    frames_seen = 0;
    ring_read   = 0;
    last_done   = -1;
    cube_runs.delete();
    run_bursts.delete();
    $fwrite(beats_fd, "# reset %0d\n", segment);
    $fwrite(regs_fd, "# reset %0d\n", segment);
    $fwrite(events_fd, "reset %0d\n", segment);
    u_mem.write_log_note($sformatf("# reset %0d", segment));
    repeat (cycles) @(negedge clk);
    unlock();
  endtask

  // FRAME-DONE HANDLER

  task automatic dump_ring_chunk(logic [31:0] write_pointer);
    int unsigned from = ring_read[30:0];
    int unsigned to = write_pointer[30:0];
    int unsigned length = (write_pointer == ring_read) ? 0 :
                          (to > from) ? to - from : ring_size - from + to;
    string path = $sformatf("%s/ring_%0d.hex", out_dir, chunk);
    int fd = $fopen(path, "w");
    for (int unsigned i = 0; i < length; i++) begin
      $fwrite(fd, "%02h", u_mem.read_byte(RING_BASE + addr_t'((from + i) % ring_size)));
      if (i % 32 == 31 || i == length - 1) $fwrite(fd, "\n");
    end
    $fclose(fd);
    $fwrite(events_fd, "ring %0d %0d %0d %08h %08h\n", segment, chunk, length, ring_read,
            write_pointer);
    chunk++;
  endtask

  task automatic handle_irq();
    logic [31:0] status;
    logic [31:0] done;
    logic [31:0] write_pointer;
    logic [31:0] value;
    reg_read(REG_IRQ_STATUS, status);
    reg_write(REG_IRQ_STATUS, status);
    if (status[IRQ_FRAME_DROPPED]) begin
      logic [31:0] refused;
      logic [31:0] aborted_count;
      reg_read(REG_ERR_STATUS, value);
      reg_read(REG_FRAMES_DROPPED, refused);
      reg_read(REG_FRAMES_ABORTED, aborted_count);
      $fwrite(events_fd, "dropped %0d err %08h refused %0d aborted %0d\n", segment, value, refused,
              aborted_count);
      dropped_interrupts++;
      if (!drop_race && (refused > refusals || aborted_count > aborted.num())) begin
        $fflush();
        $fatal(1, "TEST FAILED frame dropped: %s, %s",
               $sformatf("FRAMES_DROPPED %0d (expected %0d)", refused, refusals),
               $sformatf("FRAMES_ABORTED %0d (expected %0d), ERR_STATUS %h", aborted_count,
                         aborted.num(), value));
      end
    end
    if (status[IRQ_ERROR]) begin
      reg_read(REG_ERR_STATUS, value);
      error_irq_bits |= value;
      $fwrite(events_fd, "error %0d err %08h\n", segment, value);
    end
    if (status[IRQ_FRAME_DONE]) begin
      reg_read(REG_LAST_DONE, done);
      reg_read(REG_RING_WR_PTR, write_pointer);

      // Dump the back-end results of every frame finished since the last event, before the slot
      // can be taken again.
      for (int f = last_done + 1; f <= int'(done[15:0]); f++) begin
        int unsigned slot = frame_slot(f);
        int unsigned range_log2 = frame_shape.exists(f) ? frame_shape[f][3:0] : 7;
        int unsigned loops_log2 = frame_shape.exists(f) ? frame_shape[f][7:4] : 5;
        int unsigned bytes_per_plane = (loop_channels(f) * sample_bytes(f)) << loops_log2;
        if (aborted.exists(f)) continue;
        u_mem.dump(CUBE_BASE[slot], longint'(bytes_per_plane) << range_log2, $sformatf(
                   "%s/doppler_%0d_%0d.hex", out_dir, segment, f));
        u_mem.dump(POWER_BASE[slot], longint'(4) << (range_log2 + power_row_log2(f)), $sformatf(
                   "%s/power_%0d_%0d.hex", out_dir, segment, f));
        $fwrite(events_fd, "done %0d %0d %0d %0d\n", segment, f, slot, cycle);
        done_cycle[f] = ring_b_cycle;
        if (last_beat_cycle.exists(f) && phase_monitor) begin
          $display("tb_top: frame %0d done at cycle %0d, %.3f ms after its last chirp", f,
                   ring_b_cycle, cycles_to_ms(ring_b_cycle - last_beat_cycle[f]));
          $fflush();
        end
        frames_seen++;
        frames_total++;
      end
      last_done = int'(done[15:0]);
      // Software holds the first frame long enough for the next one to meet a full ring
      if (drain_delay != 0) begin
        logic [31:0] status_word;
        for (int unsigned waited = 0; waited < drain_delay; waited += 1000) begin
          repeat (1000) @(posedge clk);
          reg_read(REG_STATUS, status_word);
          if (status_word[5]) ring_full_seen = 1'b1;
        end
        drain_delay = 0;
        reg_read(REG_RING_WR_PTR, write_pointer);
      end
      dump_ring_chunk(write_pointer);
      ring_read = write_pointer;
      reg_write(REG_RING_RD_PTR, ring_read);
    end
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (irq && handler_enable && rst_n) begin
        handler_busy = 1'b1;
        handle_irq();
        handler_busy = 1'b0;
      end
    end
  end

  // STREAM
  task automatic send_frame(int frame, int chirps = -1);
    note_request();
    ports_done = 0;
    command_frame = frame;
    command_chirps = chirps;
    streaming = 1'b1;
    frame_command++;
    wait (ports_done == NUM_PORTS);
    streaming = 1'b0;
  endtask

  task automatic set_timing(int unsigned interval, int unsigned period);
    beat_interval = interval;
    chirp_period  = period;
  endtask

  task automatic wait_frames(int unsigned count, longint unsigned timeout);
    longint unsigned limit = cycle + timeout;
    while (frames_seen < count) begin
      @(posedge clk);
      if (cycle > limit) begin
        fail($sformatf("%0d frames done after %0d cycles, expected %0d", frames_seen, timeout, count
             ));
        return;
      end
    end
  endtask

  task automatic wait_idle(longint unsigned timeout);
    logic [31:0] status;
    longint unsigned limit = cycle + timeout;
    do begin
      repeat (50) @(posedge clk);
      reg_read(REG_STATUS, status);
      if (cycle > limit) begin
        fail($sformatf("STATUS %h not idle after %0d cycles", status, timeout));
        return;
      end
    end while (!status[0]);
  endtask

  task automatic final_checks(int unsigned frames, int unsigned dropped,
                              int unsigned aborted_frames = 0);
    logic [31:0] value;
    reg_read(REG_FRAMES_DONE, value);
    if (value != frames) fail($sformatf("FRAMES_DONE %0d, expected %0d", value, frames));
    reg_read(REG_FRAMES_DROPPED, value);
    if (value != dropped) fail($sformatf("FRAMES_DROPPED %0d, expected %0d", value, dropped));
    reg_read(REG_FRAMES_ABORTED, value);
    if (value != aborted_frames) begin
      fail($sformatf("FRAMES_ABORTED %0d, expected %0d", value, aborted_frames));
    end
    reg_read(REG_AXI_ERR_COUNT, value);
    if (value != 0) fail($sformatf("AXI_ERR_COUNT %0d, expected 0", value));
    if (beats_lost != 0) fail($sformatf("%0d beats sent while TREADY was low", beats_lost));
    reg_read(REG_FRAME_NUM, value);
    if (granted > 0 && value != granted - 1) begin
      fail($sformatf("FRAME_NUM %0d, expected %0d", value, granted - 1));
    end
    begin
      logic [31:0] excess;
      reg_read(REG_DROPPED_BEATS, value);
      reg_read(REG_EXCESS_CHIRPS, excess);
      $fwrite(events_fd, "counters %0d %0d %0d\n", segment, value, excess);
    end
    for (int x = 0; x < NUM_RX; x++) begin
      reg_read(REG_ADC_SAT + 16'(4 * x), value);
      $fwrite(events_fd, "adc_sat %0d %0d %0d\n", segment, x, value);
    end
    $display("figure memory: %0d read and %0d write bursts, at most %0d reads and %0d writes %s",
             u_mem.read_bursts, u_mem.write_bursts, u_mem.max_reads_outstanding,
             u_mem.max_writes_outstanding, "outstanding in the run");
    if (u_mem.protocol_errors != 0) fail("AXI protocol errors");
    if (u_mem.unwritten_reads != 0) begin
      fail($sformatf("%0d read beats from memory never written", u_mem.unwritten_reads));
    end
  endtask


  // PHASE MONITOR
  // The cube-write and plane-read phases of each frame are found at the AXI port. Each phase edge
  // queues a read of the client's memory port counters, which the counter process makes over APB a
  // few cycles later.
  typedef enum int unsigned {
    PHASE_CUBE_WRITE,
    PHASE_PLANE_READ
  } phase_e;

  typedef struct {
    phase_e          phase;
    int              frame;
    bit              last;
    longint unsigned cycle;
  } phase_edge_t;

  bit              phase_monitor = 1'b0;
  phase_edge_t     phase_edges           [$];
  int unsigned     edges_queued = 0;
  int unsigned     edges_read = 0;
  logic     [31:0] edge_beats            [int];  // keyed by phase_key()
  logic     [31:0] edge_active           [int];
  longint unsigned edge_cycle            [int];
  longint unsigned edge_delay            [int];  // cycles from the edge to the counter read
  int unsigned     cube_aw_total = 0;
  int unsigned     cube_aw_next = 0;  // first burst of aw_frame
  int              aw_frame = 0;
  int unsigned     cube_b_total = 0;
  int unsigned     cube_b_base = 0;  // B responses before b_frame
  int              b_frame = 0;
  int              read_frames           [$];  // frames whose cube writes are done, in order
  bit              read_started = 1'b0;
  addr_t           read_low;
  addr_t           read_high;
  addr_t           last_plane;
  int unsigned     last_plane_beats = 0;
  int unsigned     plane_beats = 0;
  addr_t           tag_addr              [NUM_AXI_IDS];
  bit              tag_busy              [NUM_AXI_IDS];
  addr_t           doppler_writes        [$];  // write-back and power bursts awaiting B, in order
  longint unsigned doppler_b_cycle       [2];  // last write-back B response into each slot
  int              fence_frame = -1;  // frame whose slot must see no Doppler or angle traffic
  int unsigned     fence_slot = 0;

  function automatic int phase_key(phase_e phase, int frame, bit last);
    return frame * 4 + int'(phase) * 2 + int'(last);
  endfunction

  function automatic void mark_phase(phase_e phase, int frame, bit last);
    phase_edges.push_back('{phase: phase, frame: frame, last: last, cycle: cycle});
    edge_cycle[phase_key(phase, frame, last)] = cycle;
    edges_queued++;
  endfunction

  function automatic int unsigned plane_bytes(int frame);
    logic [31:0] shape = frame_shape.exists(frame) ? frame_shape[frame] : 32'h57;
    return (loop_channels(frame) * sample_bytes(frame)) << shape[7:4];
  endfunction

  function automatic int unsigned frame_planes(int frame);
    logic [31:0] shape = frame_shape.exists(frame) ? frame_shape[frame] : 32'h57;
    return 1 << shape[3:0];
  endfunction

  function automatic bit in_slot(int unsigned slot, addr_t addr);
    return (addr >= CUBE_BASE[slot] && addr < CUBE_BASE[slot] + addr_t'(CUBE_SIZE)) ||
        (addr >= POWER_BASE[slot] && addr < POWER_BASE[slot] + addr_t'(POWER_SIZE));
  endfunction

  function automatic void arm_plane_read();
    int frame = read_frames[0];
    int unsigned slot = frame_slot(frame);
    read_started = 1'b0;
    last_plane_beats = 0;
    read_low = CUBE_BASE[slot];
    read_high = CUBE_BASE[slot] + addr_t'(plane_bytes(frame)) * addr_t'(frame_planes(frame));
    last_plane = read_high - addr_t'(plane_bytes(frame));
    plane_beats = plane_bytes(frame) / 32;
  endfunction

  always @(posedge clk) begin
    if (phase_monitor && rst_n) begin
      // Cube-write phase, from the first AW of a frame to the B response of its last
      if (awvalid && awready && awid == AXI_ID_W'(WR_CUBE)) begin
        if (cube_aw_total == cube_aw_next) begin
          mark_phase(PHASE_CUBE_WRITE, aw_frame, 1'b0);
          cube_aw_next += cube_beats(aw_frame) / 8;
          aw_frame++;
        end
        cube_aw_total++;
      end
      if (bvalid && bready && bid == AXI_ID_W'(WR_CUBE)) begin
        cube_b_total++;
        if (cube_b_total == cube_b_base + cube_beats(b_frame) / 8) begin
          mark_phase(PHASE_CUBE_WRITE, b_frame, 1'b1);
          if (fence_frame == b_frame) fence_frame = -1;
          read_frames.push_back(b_frame);
          if (read_frames.size() == 1) arm_plane_read();
          cube_b_base = cube_b_total;
          b_frame++;
        end
      end

      // Plane-read phase, from the first read of the slot to the last R beat of its last plane
      if (arvalid && arready) begin
        tag_addr[arid] = araddr;
        tag_busy[arid] = 1'b1;
        if (read_frames.size() > 0 && !read_started && araddr >= read_low && araddr < read_high)
        begin
          mark_phase(PHASE_PLANE_READ, read_frames[0], 1'b0);
          read_started = 1'b1;
        end
      end
      if (rvalid && rready) begin
        if (read_frames.size() > 0 && read_started && tag_addr[rid] >= last_plane &&
            tag_addr[rid] < read_high) begin
          last_plane_beats++;
          if (last_plane_beats == plane_beats) begin
            mark_phase(PHASE_PLANE_READ, read_frames[0], 1'b1);
            void'(read_frames.pop_front());
            if (read_frames.size() > 0) arm_plane_read();
          end
        end
        if (rlast) tag_busy[rid] = 1'b0;
      end

      // Doppler write-back and power rows, B responses in order on their ID
      if (awvalid && awready && awid == AXI_ID_W'(WR_DOPPLER)) doppler_writes.push_back(awaddr);
      if (bvalid && bready && bid == AXI_ID_W'(WR_DOPPLER) && doppler_writes.size() > 0) begin
        automatic addr_t addr = doppler_writes.pop_front();
        for (int unsigned slot = 0; slot < 2; slot++) begin
          if (in_slot(slot, addr)) doppler_b_cycle[slot] = cycle;
        end
      end

      // A freed slot sees no Doppler or angle traffic until its next frame has written its cube
      if (fence_frame >= 0) begin
        if (arvalid && arready && in_slot(fence_slot, araddr)) begin
          fail($sformatf("read at %h in slot %0d after the slot was seen FREE", araddr,
                         fence_slot));
        end
        if (awvalid && awready && awid == AXI_ID_W'(WR_DOPPLER) &&
            in_slot(fence_slot, awaddr)) begin
          fail($sformatf(
               "Doppler write at %h in slot %0d after the slot was seen FREE", awaddr, fence_slot));
        end
      end
    end
  end

  // Reads of the Doppler engine or the angle engine into a slot that have not returned
  function automatic int unsigned reads_in_slot(int unsigned slot);
    int unsigned count = 0;
    for (int t = 0; t < NUM_AXI_IDS; t++) if (tag_busy[t] && in_slot(slot, tag_addr[t])) count++;
    return count;
  endfunction

  function automatic int unsigned doppler_writes_in_slot(int unsigned slot);
    int unsigned count = 0;
    foreach (doppler_writes[k]) if (in_slot(slot, doppler_writes[k])) count++;
    return count;
  endfunction

  // MEMORY PORT COUNTERS
  // Beats and active cycles of one client, the pair that every ratio is built from
  task automatic read_mem_counters(int unsigned client, output logic [31:0] beats,
                                   output logic [31:0] active);
    reg_write(REG_MEM_STAT_CTRL, 32'h1);  // snapshot
    reg_read(REG_MEM_COUNTERS + 16'(16 * client), beats);
    reg_read(REG_MEM_COUNTERS + 16'(16 * client + 8), active);
  endtask

  initial begin
    forever begin
      phase_edge_t phase_edge;
      logic [31:0] beats;
      logic [31:0] active;
      int key;
      wait (edges_queued > edges_read);
      // The counters lag their events by two cycles
      repeat (2) @(posedge clk);
      phase_edge = phase_edges.pop_front();
      key = phase_key(phase_edge.phase, phase_edge.frame, phase_edge.last);
      read_mem_counters((phase_edge.phase == PHASE_CUBE_WRITE) ? CLIENT_CUBE : CLIENT_DOPPLER_READ,
                        beats, active);
      edge_beats[key]  = beats;
      edge_active[key] = active;
      edge_delay[key]  = cycle - phase_edge.cycle;
      edges_read++;
      if (phase_edge.last) begin
        logic [31:0] phase_beats;
        logic [31:0] phase_active;
        real ratio;
        ratio = phase_ratio(phase_edge.phase, phase_edge.frame, phase_beats, phase_active);
        $display("tb_top: frame %0d %s phase ended at cycle %0d, useful beats %.1f%%",
                 phase_edge.frame, (phase_edge.phase == PHASE_CUBE_WRITE) ? "cube-write" :
                 "plane-read", phase_edge.cycle, ratio);
        $fflush();
      end
    end
  end

  function automatic real cycles_to_ms(longint unsigned cycles);
    return real'(cycles) / (CLOCK_MHZ * 1000.0);
  endfunction

  // Useful-beat ratio of one phase of one frame in percent, or -1 when an edge was not seen
  function automatic real phase_ratio(phase_e phase, int frame, output logic [31:0] beats,
                                      output logic [31:0] active);
    int first = phase_key(phase, frame, 1'b0);
    int last = phase_key(phase, frame, 1'b1);
    if (!edge_beats.exists(first) || !edge_beats.exists(last)) return -1.0;
    beats  = edge_beats[last] - edge_beats[first];
    active = edge_active[last] - edge_active[first];
    return (active == 0) ? -1.0 : 100.0 * real'(beats) / real'(active);
  endfunction

  // Latency and useful-beat figures of every frame against the requirements
  task automatic performance_report(int frames, bit check_ratios);
    real worst_latency = 0.0;
    real worst_write = 100.0;
    real worst_read = 100.0;
    wait (edges_queued == edges_read);
    for (int f = 0; f < frames; f++) begin
      logic [31:0] beats;
      logic [31:0] active;
      real ratio;
      if (!done_cycle.exists(f) || !last_beat_cycle.exists(f)) begin
        fail($sformatf("frame %0d: no latency, its last chirp or its header was not seen", f));
      end else begin
        real latency = cycles_to_ms(done_cycle[f] - last_beat_cycle[f]);
        $display("figure frame %0d latency %.3f ms (%0d cycles %s)", f, latency,
                 done_cycle[f] - last_beat_cycle[f], "from the last chirp to the header B");
        if (latency > worst_latency) worst_latency = latency;
        if (latency > LATENCY_LIMIT_MS) begin
          fail($sformatf("frame %0d latency %.3f ms above %.1f ms", f, latency, LATENCY_LIMIT_MS));
        end
      end

      ratio = phase_ratio(PHASE_CUBE_WRITE, f, beats, active);
      $display("figure frame %0d cube-write useful beats %.1f%% (%0d beats, %0d active, %0d cycles)", f,
               ratio, beats, active, phase_length(PHASE_CUBE_WRITE, f));
      if (ratio < worst_write) worst_write = ratio;
      if (check_ratios && ratio < CUBE_WRITE_MIN_PERCENT) begin
        fail($sformatf("frame %0d cube-write useful beats %.1f%% below %.0f%%", f, ratio,
                       CUBE_WRITE_MIN_PERCENT));
      end

      ratio = phase_ratio(PHASE_PLANE_READ, f, beats, active);
      $display("figure frame %0d plane-read useful beats %.1f%% (%0d beats, %0d active, %0d cycles)", f,
               ratio, beats, active, phase_length(PHASE_PLANE_READ, f));
      if (ratio < worst_read) worst_read = ratio;
      if (check_ratios && ratio < PLANE_READ_MIN_PERCENT) begin
        fail($sformatf("frame %0d plane-read useful beats %.1f%% below %.0f%%", f, ratio,
                       PLANE_READ_MIN_PERCENT));
      end
    end
    $display("figure worst latency %.3f ms, lowest useful beats %.1f%% cube-write, %.1f%% plane-read",
             worst_latency, worst_write, worst_read);

    // Bus bytes of each client since reset, whole beats
    for (int unsigned client = 0; client < NUM_WR_CLIENTS + NUM_RD_CLIENTS; client++) begin
      logic [31:0] beats;
      logic [31:0] active;
      read_mem_counters(client, beats, active);
      $display("figure client %0d bytes per frame %0d (%0d beats in %0d frames)", client,
               (longint'(beats) * 32) / frames, beats, frames);
    end
  endtask

  function automatic longint phase_length(phase_e phase, int frame);
    int first = phase_key(phase, frame, 1'b0);
    int last = phase_key(phase, frame, 1'b1);
    if (!edge_cycle.exists(first) || !edge_cycle.exists(last)) return -1;
    return longint'(edge_cycle[last] - edge_cycle[first]);
  endfunction

  // SCENARIOS
  task automatic run_e2e();
    send_good_frames(0, 3);
    finish(3, 1);
  endtask

  // Both resets go down together with cube writes and plane reads in flight.
  task automatic run_reset_all();
    send_frame(0);
    send_frame(1, 100);
    reset_block(1'b1, 5);
    leave_reset(1'b1);
    program_regions();
    program_profile();
    enable();
    send_good_frames(0, 2);
    finish(2, 1);
  endtask

  // The block alone is reset after ENABLE is cleared and IDLE is seen, while the stream keeps
  // running. The memory model keeps its state and must see no transfer from the block.
  task automatic run_reset_block();
    send_frame(0);
    fork
      send_frame(1);
      begin
        repeat (100_000) @(posedge clk);
        disable_block();
      end
    join
    fork
      send_frame(2);
      begin
        wait_idle(2_000_000);
        if (u_mem.reads_outstanding() != 0 || u_mem.writes_outstanding() != 0) begin
          fail("AXI transactions outstanding while STATUS.IDLE is set");
        end
        repeat (1000) @(posedge clk);
        reset_block(1'b0, 5);
        leave_reset(1'b0, 1'b0);
      end
    join
    program_regions();
    program_profile();
    enable();
    send_good_frames(0, 2);
    finish(2, 0);
  endtask

  // Good frames, each sent once the frame two before it has finished, so a slot is free.
  task automatic send_good_frames(int first, int count);
    int unsigned base = frames_seen;
    for (int k = 0; k < count; k++) begin
      if (k >= 2) wait_frames(base + k - 1, 1_500_000);
      send_frame(first + k);
    end
  endtask

  task automatic finish(int unsigned frames, int unsigned dropped, int unsigned aborted_frames = 0,
                        longint unsigned timeout = 1_500_000);
    wait_frames(frames, timeout);
    disable_block();
    wait_idle(1_000_000);
    repeat (10) @(posedge clk);
    wait (!handler_busy && !irq);
    final_checks(frames, dropped, aborted_frames);
  endtask

  // An early frame start after chirp 200 aborts the frame, and three good frames follow.
  task automatic run_abort();
    expect_abort(0);
    send_frame(0, 200);
    send_good_frames(1, 3);
    finish(3, 1, 1);
    check_abort_bits(32'h1 << ERR_ABORT_EARLY_START);
  endtask

  // One port lags the others. Within 2T - A - F nothing is lost, beyond it the frame is aborted.
  task automatic run_skew(bit outside);
    int unsigned limit = 2 * chirp_period - (beat_interval << 7) - (128 * NUM_RX / 2);
    port_skew[NUM_PORTS-1] = outside ? limit + 96 : limit - 96;
    $fwrite(events_fd, "skew %0d limit %0d\n", port_skew[NUM_PORTS-1], limit);
    if (outside) expect_abort(0);
    send_frame(0);
    port_skew[NUM_PORTS-1] = 0;
    if (outside) send_frame(1);
    finish(1, 1, outside);
    check_abort_bits(outside ? 32'h1 << ERR_ABORT_OVERFLOW : 32'h0);
  endtask

  // Stream faults in frame 0: lost tail and TLAST, wrong slot, extra beats, and a lost TLAST on
  // the last chirp that only the chirp timeout closes.
  task automatic run_stream_faults();
    staged[12] = 32'd3000;
    program_profile();
    fault_drop_tail[1%NUM_PORTS][g_xcvr[0].u_xcvr.fault_key(0, 100)] = 10;
    fault_slot[2%NUM_PORTS][g_xcvr[0].u_xcvr.fault_key(0, 50)] = 7;
    fault_extra[(NUM_PORTS-1)][g_xcvr[0].u_xcvr.fault_key(0, 70)] = 5;
    fault_drop_tail[0][g_xcvr[0].u_xcvr.fault_key(0, NUM_TX*32-1)] = 3;
    send_frame(0);
    repeat (6000) @(negedge clk);
    send_frame(1);
    finish(2, 1);
  endtask

  task automatic run_one_frame();
    send_frame(0);
    finish(1, 1);
  endtask

  task automatic run_duplicate_map();
    duplicate_map = 1'b1;
    program_tables(0, 7, 5);
    send_frame(0);
    finish(1, 1);
  endtask

  // A five-cell Doppler CFAR window and slow write responses on the Doppler ID. A slot is reused,
  // so the header and the slot release must wait for every Doppler B response.
  task automatic run_slow_doppler_b();
    staged[5] = 32'h1 | 32'd1 << 8 | 32'd1 << 16 | 32'd1 << 24;  // gd 1, td 1, gr 1
    staged[6] = 32'd2 | 32'd2 << 8;  // tr 2
    staged[7] = 32'd1024 | 32'd256 << 16;
    program_profile();
    u_mem.extra_write_latency[WR_DOPPLER] = 400;
    send_good_frames(0, 3);
    finish(3, 1);
  endtask

  // Every cell is a detection, so the list overflows, and the ring holds one worst-case frame.
  // Software drains it late, so the writer meets a full ring.
  task automatic run_ring_overflow();
    staged[5] = 32'd1 << 16;  // Doppler test off, td 1 to keep the profile valid
    disable_block();
    wait_idle(10_000);
    program_profile();
    ring_size = 32 + 2 * LIST_DEPTH * 16;
    reg_write(REG_RING_SIZE, ring_size);
    enable();
    drain_delay = 700_000;
    send_good_frames(0, 3);
    finish(3, 1);
    if (!ring_full_seen) fail("STATUS.RING_FULL never seen while software held the ring");
  endtask

  // A new profile (N = 256, table bank 1) is committed while frame 0 is still in the back end.
  // Writes to the bank frame 0 uses and to region registers must be refused meanwhile.
  task automatic run_profile_change();
    logic [31:0] status;
    send_frame(0);
    reg_write(TABLE_RANGE_WINDOW, 32'h1234, 1'b1);
    reg_write(REG_CUBE_SIZE, CUBE_SIZE, 1'b1);
    program_tables(1, 8, 5);
    staged[0] = 32'h58;
    staged[1] = 32'h1f;
    staged[8] = 32'hf;
    program_profile();
    reg_read(REG_STATUS, status);
    if (status[4:1] == 4'b0) fail("profile change was not made while a frame was in flight");
    set_timing(4, 2200);
    send_frame(1);
    finish(2, 1);
  endtask

  // Frames back to back at the timing of the plusargs, with the latency and useful-beat figures.
  // The first frame start after the reset beat is the only refusal expected.
  task automatic run_continuous();
    int unsigned frames = 3;
    logic [31:0] value;
    void'($value$plusargs("frames=%d", frames));
    phase_monitor = 1'b1;
    for (int f = 0; f < int'(frames); f++) send_frame(f);
    finish(frames, 1, 0, 8_000_000);
    reg_read(REG_ERR_STATUS, value);
    if (value[ERR_NO_FREE_SLOT] || value[ERR_ABORT_EARLY_START] || value[ERR_ABORT_OVERFLOW]) begin
      fail($sformatf("ERR_STATUS %h, a frame was refused for want of a slot or aborted", value));
    end
    reg_read(REG_DROPPED_BEATS, value);
    if (value != 0) fail($sformatf("DROPPED_BEATS %0d", value));
    performance_report(frames, 1'b1);
  endtask

  // The B response of frame 0's last write-back burst is held until frame 1 has been sent, so slot 0
  // can be freed only long after CFAR and the angle engine are done with frame 0. Frame 2 waits for
  // that slot and starts in the first cycles after STATUS shows it FREE. By default the last burst
  // is held. With +hold_plane_start the last plane's first burst is held, so the later write-back
  // bursts queue behind it on their ID while frame 1's cube writes need write slots.
  task automatic run_slot_wait();
    logic [31:0] status;
    int unsigned hold = 400_000;
    longint unsigned free_cycle;
    longint unsigned write_back_done;
    int unsigned plane = (NUM_VCH * 4) << committed[0][7:4];
    void'($value$plusargs("slot_hold=%d", hold));
    // With +hold_plane_start the first write-back burst of the last plane is held instead, so every
    // later Doppler write queues behind it on its ID while frame 1 streams in.
    if ($test$plusargs("hold_plane_start")) begin
      u_mem.hold_write(AXI_ID_W'(WR_DOPPLER),
                       CUBE_BASE[0] + addr_t'(plane) * addr_t'((1 << committed[0][3:0]) - 1), hold);
    end else begin
      u_mem.hold_write(AXI_ID_W'(WR_DOPPLER),
                       CUBE_BASE[0] + addr_t'(plane) * addr_t'(1 << committed[0][3:0]) - 512, hold);
    end
    phase_monitor = 1'b1;
    send_frame(0);
    send_frame(1);
    reg_read(REG_STATUS, status);
    if (status[2:1] == 2'd0) fail("slot 0 FREE before frame 2 was ready, so nothing waited for it");
    while (status[2:1] != 2'd0) begin
      repeat (4) @(posedge clk);
      reg_read(REG_STATUS, status);
      if (cycle > 5_000_000) begin
        fail("slot 0 never became FREE");
        break;
      end
    end
    free_cycle = cycle;
    write_back_done = doppler_b_cycle[0];
    $fwrite(events_fd, "slot_free %0d 0 %0d\n", segment, free_cycle);
    if (reads_in_slot(0) != 0) begin
      fail($sformatf("%0d reads of slot 0 outstanding when it was seen FREE", reads_in_slot(0)));
    end
    if (doppler_writes_in_slot(0) != 0) begin
      fail($sformatf("%0d Doppler writes to slot 0 without B response when it was seen FREE",
                     doppler_writes_in_slot(0)));
    end
    fence_slot  = 0;
    fence_frame = 2;
    send_frame(2);
    finish(3, 1, 0, 3_000_000);
    $display("tb_top: slot 0 last write-back B at %0d, frame 0 header B at %0d, FREE seen at %0d",
             write_back_done, done_cycle.exists(0) ? done_cycle[0] : 0, free_cycle);
    if (!done_cycle.exists(0) || done_cycle[0] < write_back_done || done_cycle[0] > free_cycle) begin
      fail("frame 0 header B not between its last write-back B and the slot release");
    end
    if (write_back_done < longint'(hold)) fail("the held write-back burst was not the last one");
    performance_report(3, 1'b0);
  endtask

  // Profile fields and stream timing from plusargs
  task automatic apply_plusargs();
    int unsigned value;
    if ($value$plusargs("n_log2=%d", value)) staged[0][3:0] = 4'(value);
    if ($value$plusargs("l_log2=%d", value)) staged[0][7:4] = 4'(value);
    if ($value$plusargs("range_scale=%h", value)) staged[1] = value;
    if ($value$plusargs("doppler_scale=%h", value)) staged[2] = value;
    if ($value$plusargs("power_shift=%d", value)) staged[4] = value;
    if ($value$plusargs("alpha_d=%d", value)) staged[7][15:0] = 16'(value);
    if ($value$plusargs("beat_interval=%d", value)) beat_interval = value;
    if ($value$plusargs("chirp_period=%d", value)) chirp_period = value;
    if ($test$plusargs("compress")) staged[0][PROFILE_COMPRESS_BIT] = 1'b1;
    if ($value$plusargs("cfar_gd=%d", value)) staged[5][10:8] = 3'(value);
    if ($value$plusargs("cfar_td=%d", value)) staged[5][20:16] = 5'(value);

    // Doppler-division MIMO, bands as one hex number with a nibble per transmitter
    if ($test$plusargs("ddm")) begin
      logic [63:0] bands = '0;
      staged[PROFILE_MIMO][0] = 1'b1;
      if ($value$plusargs("ddm_bands=%d", value)) staged[PROFILE_MIMO][6:4] = 3'(value);
      if ($value$plusargs("ambig_shift=%d", value)) staged[PROFILE_MIMO][12:8] = 5'(value);
      if ($value$plusargs("tx_enable=%h", value)) staged[PROFILE_MIMO][16+:NUM_TX] = NUM_TX'(value);
      void'($value$plusargs("tx_bands=%h", bands));
      staged[PROFILE_BAND0] = bands[31:0];
      staged[PROFILE_BAND0+1] = 32'(bands[47:32]);
    end

    // memory and stream stalls
    if ($value$plusargs("mem_stall=%d", value)) u_mem.stall_percent = value;
    if ($value$plusargs("read_latency=%d", value)) u_mem.read_latency = value;
    if ($value$plusargs("read_jitter=%d", value)) u_mem.read_jitter = value;
    if ($value$plusargs("stream_stall=%d", value)) stream_stall_percent = value;
    if ($value$plusargs("stream_stall_max=%d", value)) stream_stall_max = value;
  endtask

  // FEATURE TESTS
`include "dv/top/tb_top_features.svh"
`include "dv/top/tb_top_profile.svh"
`include "dv/top/tb_top_reset.svh"
`include "dv/top/tb_top_race.svh"
`include "dv/top/tb_top_access.svh"
`include "dv/top/tb_top_size.svh"
`include "dv/top/tb_top_compress.svh"
`include "dv/top/tb_top_ddm.svh"
`include "dv/top/tb_top_abort.svh"
`include "dv/top/tb_top_late.svh"

  initial begin
    void'($value$plusargs("out=%s", out_dir));
    void'($value$plusargs("scenario=%s", scenario));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if ($test$plusargs("continue_on_error")) begin
      u_apb.fatal_on_error = 1'b0;
      u_mem.set_fatal(1'b0);
    end
    beats_fd  = $fopen({out_dir, "/adc_beats.txt"}, "w");
    regs_fd   = $fopen({out_dir, "/registers.txt"}, "w");
    events_fd = $fopen({out_dir, "/events.txt"}, "w");
    if (beats_fd == 0 || regs_fd == 0 || events_fd == 0) begin
      $fatal(1, "TEST FAILED cannot write to %s", out_dir);
    end
    u_mem.start_write_log(NUM_AXI_IDS'(1) << WR_CUBE, {out_dir, "/axi_writes.txt"});
    default_profile();
    committed = staged;

    scene = new();
    begin
      string scene_path = "dv/tests/cases/three_targets.scene";
      void'($value$plusargs("scene=%s", scene_path));
      scene.load(scene_path);
    end
    $fwrite(events_fd, "scenario %s\nbuild %0d %0d %0d\n", scenario, NUM_RX, RANGE_MAX, LIST_DEPTH);

    // Power-up with both resets
    repeat (5) @(negedge clk);
    leave_reset(1'b1);
    reg_expect(REG_STATUS, 32'h1, "STATUS after reset");
    reg_expect(REG_BUILD, 32'(NUM_RX) | 32'($clog2(RANGE_MAX)) << 8 | 32'($clog2(LIST_DEPTH)) << 16 |
               32'(NUM_TX) << 24, "BUILD");
    // Chirps leave the range FFT 176 cycles of slack per chirp in every build
    set_timing((NUM_RX == 4) ? 2 : 4, 128 * NUM_RX / 2 + 176);
    apply_plusargs();
    program_regions();
    program_tables(0, staged[0][3:0], staged[0][7:4]);
    program_profile();
    enable();

    case (scenario)
      "e2e": run_e2e();
      "reset_all": run_reset_all();
      "reset_block": run_reset_block();
      "reset_traffic": run_reset_traffic();
      "abort": run_abort();
      "skew_inside": run_skew(1'b0);
      "skew_outside": run_skew(1'b1);
      "stream_faults": run_stream_faults();
      "duplicate_map": run_duplicate_map();
      "one_frame": run_one_frame();
      "slow_doppler_b": run_slow_doppler_b();
      "ring_overflow": run_ring_overflow();
      "profile_change": run_profile_change();
      "profile_overlap": run_profile_overlap();
      "continuous": run_continuous();
      "slot_wait": run_slot_wait();
      "commit_before_request": run_commit_race(-1);
      "commit_with_request": run_commit_race(0);
      "commit_after_request": run_commit_race(1);
      "size_change_1024": run_size_change();
      "overflow_next_frame": run_overflow_next_frame();
      "enable_race": run_enable_race();
      "table_lock_race": run_table_lock_race();
      "size_write_race": run_size_write_race();
      "abort_both_reasons": run_abort_both_reasons();
      "size_gap": run_size_gap();
      "compress_alternate": run_compress_alternate();
      "compress_abort": run_compress_abort();
      "cube_format": run_cube_format();
      "compress_ecc": run_compress_ecc();
      "compress_reset_cube_write": run_compress_reset(1'b0);
      "compress_reset_doppler": run_compress_reset(1'b1);
      "compress_overlap": run_compress_overlap();
      "ddm_disabled_tx": run_ddm_disabled_tx();
      "ddm_alternate": run_ddm_alternate();
      "ddm_refused": run_ddm_refused();
      "ddm_stream_faults": run_ddm_stream_faults();
      "ddm_profiles": run_ddm_profiles(1'b0);
      "ddm_list_overflow": run_ddm_profiles(1'b1);
      "ddm_cfar_edges": run_ddm_cfar_edges();
      "ddm_reset_doppler": run_ddm_reset_doppler();
      "abort_inflight": run_abort_inflight();
      "late_flags": run_late_flags(1'b0);
      "late_flags_abort": run_late_flags(1'b1);
      "late_flags_after_abort": run_late_flags_after_abort();
      default: run_feature_scenario(scenario);
    endcase

    $fwrite(events_fd, "end %0d\n", cycle);
    $fclose(beats_fd);
    $fclose(regs_fd);
    $fclose(events_fd);
    u_mem.stop_write_log();
    $display("tb_top: %0d frames done, %0d beats recorded, %0d cycles", frames_total,
             beats_recorded, cycle);
    errors += u_apb.errors;
    if (errors == 0) $display("TEST PASSED (simulation checks; data checked by the post step)");
    else $display("TEST FAILED %0d errors", errors);
    $finish;
  end

endmodule
