module tb_ctrl;
  import sgr_pkg::*;

  localparam int unsigned WATCHDOG = 400_000;
  localparam int unsigned NUM_STATS = NUM_WR_CLIENTS + NUM_RD_CLIENTS;
  localparam int unsigned PROFILE_WORDS = 13;
  localparam int unsigned RING_MIN = 32 + 2 * LIST_DEPTH * 16;
  localparam logic [31:0] ID_RELEASE = {16'h5352, 8'd1, 8'd2};  // block, major, minor

  // REGISTER MAP
  localparam logic [15:0] ID = 16'h000;
  localparam logic [15:0] BUILD = 16'h004;
  localparam logic [15:0] CTRL = 16'h008;
  localparam logic [15:0] STATUS = 16'h00C;
  localparam logic [15:0] IRQ_STATUS = 16'h010;
  localparam logic [15:0] IRQ_ENABLE = 16'h014;
  localparam logic [15:0] ERR_STATUS = 16'h018;
  localparam logic [15:0] FRAME_NUM = 16'h01C;
  localparam logic [15:0] FRAMES_DONE = 16'h020;
  localparam logic [15:0] FRAMES_DROPPED = 16'h024;
  localparam logic [15:0] FRAMES_ABORTED = 16'h028;
  localparam logic [15:0] LAST_DONE = 16'h02C;
  localparam logic [15:0] RING_WR_PTR = 16'h030;
  localparam logic [15:0] RING_RD_PTR = 16'h034;
  localparam logic [15:0] AXI_ERR_COUNT = 16'h038;
  localparam logic [15:0] AXI_ERR_INFO = 16'h03C;
  localparam logic [15:0] AXI_ERR_ADDR_LO = 16'h040;
  localparam logic [15:0] AXI_ERR_ADDR_HI = 16'h044;
  localparam logic [15:0] DROPPED_BEATS = 16'h048;
  localparam logic [15:0] EXCESS_CHIRPS = 16'h04C;
  localparam logic [15:0] CUBE0_BASE_LO = 16'h050;
  localparam logic [15:0] CUBE_SIZE = 16'h060;
  localparam logic [15:0] POWER0_BASE_LO = 16'h064;
  localparam logic [15:0] POWER_SIZE = 16'h074;
  localparam logic [15:0] RING_BASE_LO = 16'h078;
  localparam logic [15:0] RING_SIZE = 16'h080;
  localparam logic [15:0] MEM_STAT_CTRL = 16'h084;
  localparam logic [15:0] REPAIR_BURSTS = 16'h088;
  localparam logic [15:0] REPAIR_ZEROED = 16'h08C;
  localparam logic [15:0] ERR_ENABLE = 16'h090;
  localparam logic [15:0] ECC_INJECT = 16'h094;
  localparam logic [15:0] ECC_CLEAR = 16'h098;
  localparam logic [15:0] STAGING = 16'h100;
  localparam logic [15:0] COMMITTED = 16'h180;
  localparam logic [15:0] MEM_STATS = 16'h200;
  localparam logic [15:0] ADC_SAT = 16'h300;

  localparam logic [31:0] CTRL_ENABLE = 32'h1;
  localparam logic [31:0] CTRL_COMMIT = 32'h2;
  localparam int unsigned IRQ_FRAME_DONE = 0;
  localparam int unsigned IRQ_FRAME_DROPPED = 1;
  localparam int unsigned IRQ_ERROR = 2;
  localparam int unsigned ERR_CUBE_FORMAT = 11;
  localparam int unsigned ERR_INVALID = 16;
  localparam int unsigned ERR_NO_SLOT = 17;
  localparam int unsigned ERR_DISABLED = 18;
  localparam int unsigned ERR_ABORT_EARLY_START = 19;
  localparam int unsigned ERR_ABORT_OVERFLOW = 21;

  // Writable bits of the staging profile words
  localparam logic [31:0] PROFILE_MASK[PROFILE_WORDS] = '{
    32'h0000_01FF,
    32'h0000_03FF,
    32'h0000_00FF,
    32'h001F_0F3F,
    32'h0000_001F,
    32'h071F_0737,
    32'h0000_3F1F,
    32'hFFFF_FFFF,
    32'h0000_000F,
    32'h003F_FF01,
    32'h0000_03FF,
    32'hFFFF_0001,
    32'h0000_FFFF
  };

  // Table bases, length and stored bits, in register-map order
  localparam logic [15:0] TABLE_BASE[4][2] = '{
    '{16'h4000, 16'h5000},
    '{16'h6000, 16'h6400},
    '{16'h6800, 16'h6C00},
    '{16'h7000, 16'h7400}
  };
  localparam int unsigned TABLE_LENGTH[4] = '{RANGE_MAX, LOOPS_MAX, NUM_VCH, NUM_VCH};
  localparam logic [31:0] TABLE_MASK[4] = '{32'h0000_FFFF, 32'h0000_FFFF, 32'hFFFF_FFFF, 32'h0000_8F3F};

  typedef logic [31:0] profile_words_t[PROFILE_WORDS];

  typedef struct {
    logic [39:0] cube_base[2];
    logic [31:0] cube_size;
    logic [39:0] power_base[2];
    logic [31:0] power_size;
    logic [39:0] ring_base;
    logic [31:0] ring_size;
  } regions_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "TEST FAILED watchdog after %0d cycles", cycle);
    end
  end

  // DUT PORTS
  logic                                psel = 1'b0;
  logic                                penable = 1'b0;
  logic                                pwrite = 1'b0;
  logic [APB_ADDR_W-1:0]               paddr = '0;
  logic [APB_DATA_W-1:0]               pwdata = '0;
  logic [3:0]                          pstrb = '0;
  logic [APB_DATA_W-1:0]               prdata;
  logic                                pready;
  logic                                pslverr;
  logic                                irq;
  logic                                frame_beat = 1'b0;
  logic                                frame_start_next = 1'b0;
  logic                                frame_start = 1'b0;
  logic                                frame_grant;
  logic                                frame_slot;
  logic [FRAME_W-1:0]                  frame_num;
  profile_t                            frame_prof;
  logic                                frame_abort = 1'b0;
  logic                                frame_abort_slot = 1'b0;
  abort_reason_t                       frame_abort_reason = '0;
  err_flags_t                          frame_abort_flags = '0;
  logic                                frame_end = 1'b0;
  logic                                frame_end_slot = 1'b0;
  logic [31:0]                         frame_end_sat = '0;
  frame_ctx_t [1:0]                    ctx;
  err_flags_t [1:0]                    slot_err;
  logic [1:0][31:0]                    slot_sat;
  logic [1:0][15:0]                    slot_runs;
  logic [1:0]                          dop_done;
  logic [1:0][RANGE_W:0]               wm;
  logic                                front_done = 1'b0;
  logic                                front_done_slot = 1'b0;
  logic                                abort_done = 1'b0;
  logic                                abort_done_slot = 1'b0;
  logic                                dop_frame_valid;
  logic                                dop_frame_ready = 1'b0;
  logic                                dop_frame_slot;
  logic                                wm_valid = 1'b0;
  logic                                wm_slot = 1'b0;
  logic [RANGE_W:0]                    wm_count = '0;
  logic                                snap_done = 1'b0;
  logic                                snap_done_slot = 1'b0;
  logic                                hdr_done = 1'b0;
  logic                                hdr_done_slot = 1'b0;
  logic [NUM_ERR_SOURCES-1:0]          err_valid = '0;
  logic [NUM_ERR_SOURCES-1:0]          err_slot = '0;
  err_flags_t [NUM_ERR_SOURCES-1:0]    err_flags = '0;
  logic [NUM_ERR_SOURCES-1:0]          err_status_only = '0;
  logic                                list_overflow = 1'b0;
  ecc_inject_t [NUM_ECC_MEMS-1:0]      ecc_inject;
  ecc_event_t [NUM_ECC_MEMS-1:0]       ecc_event = '0;
  logic                                repair_count_valid = 1'b0;
  repair_count_t                       repair_count = '0;
  addr_t                               ring_base;
  logic [31:0]                         ring_size;
  logic [31:0]                         ring_rd_ptr;
  logic [31:0]                         ring_wr_ptr = '0;
  logic                                ring_full = 1'b0;
  logic                                mem_err_valid = 1'b0;
  logic                                mem_err_write = 1'b0;
  logic [CLIENT_W-1:0]                 mem_err_client = '0;
  logic [1:0]                          mem_err_resp = '0;
  addr_t                               mem_err_addr = '0;
  logic [NUM_STATS-1:0][31:0]          mem_stat_beats = '0;
  logic [NUM_STATS-1:0][31:0]          mem_stat_bursts = '0;
  logic [NUM_STATS-1:0][31:0]          mem_stat_active = '0;
  logic                                mem_idle = 1'b1;
  logic [NUM_RX-1:0][15:0]             sat_count = '0;
  logic                                ingress_busy = 1'b0;
  logic [31:0]                         dropped_beats = '0;
  logic [31:0]                         excess_chirps = '0;
  logic                                rwin_rd_en = 1'b0;
  logic                                rwin_bank = 1'b0;
  logic [RANGE_W-1:0]                  rwin_addr = '0;
  logic [15:0]                         rwin_data;
  logic                                dwin_rd_en = 1'b0;
  logic                                dwin_bank = 1'b0;
  logic [LOOP_W-1:0]                   dwin_addr = '0;
  logic [15:0]                         dwin_data;
  logic                                cal_rd_en = 1'b0;
  logic                                cal_bank = 1'b0;
  logic [VCH_W-1:0]                    cal_addr = '0;
  cplx_t                               cal_data;
  logic                                map_rd_en = 1'b0;
  logic                                map_bank = 1'b0;
  logic [VCH_W-1:0]                    map_addr = '0;
  logic [15:0]                         map_data;

  sgr_ctrl u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .psel_i            (psel),
    .penable_i         (penable),
    .pwrite_i          (pwrite),
    .paddr_i           (paddr),
    .pwdata_i          (pwdata),
    .pstrb_i           (pstrb),
    .pprot_i           (3'b000),
    .prdata_o          (prdata),
    .pready_o          (pready),
    .pslverr_o         (pslverr),
    .irq_o             (irq),
    .frame_start_next_i(frame_start_next),
    .frame_start_i     (frame_start),
    .frame_grant_o     (frame_grant),
    .frame_slot_o      (frame_slot),
    .frame_num_o       (frame_num),
    .frame_prof_o      (frame_prof),
    .frame_abort_i     (frame_abort),
    .frame_abort_slot_i(frame_abort_slot),
    .frame_abort_reason_i(frame_abort_reason),
    .frame_abort_flags_i(frame_abort_flags),
    .frame_end_i       (frame_end),
    .frame_end_slot_i  (frame_end_slot),
    .frame_end_sat_i   (frame_end_sat),
    .ctx_o             (ctx),
    .slot_err_o        (slot_err),
    .slot_sat_o        (slot_sat),
    .slot_runs_o       (slot_runs),
    .dop_done_o        (dop_done),
    .wm_o              (wm),
    .front_done_i      (front_done),
    .front_done_slot_i (front_done_slot),
    .abort_done_i      (abort_done),
    .abort_done_slot_i (abort_done_slot),
    .dop_frame_valid_o (dop_frame_valid),
    .dop_frame_ready_i (dop_frame_ready),
    .dop_frame_slot_o  (dop_frame_slot),
    .wm_valid_i        (wm_valid),
    .wm_slot_i         (wm_slot),
    .wm_count_i        (wm_count),
    .snap_done_i       (snap_done),
    .snap_done_slot_i  (snap_done_slot),
    .hdr_done_i        (hdr_done),
    .hdr_done_slot_i   (hdr_done_slot),
    .err_valid_i       (err_valid),
    .err_slot_i        (err_slot),
    .err_flags_i       (err_flags),
    .err_status_only_i (err_status_only),
    .list_overflow_i   (list_overflow),
    .ecc_inject_o      (ecc_inject),
    .ecc_event_i       (ecc_event),
    .repair_count_valid_i(repair_count_valid),
    .repair_count_i    (repair_count),
    .ring_base_o       (ring_base),
    .ring_size_o       (ring_size),
    .ring_rd_ptr_o     (ring_rd_ptr),
    .ring_wr_ptr_i     (ring_wr_ptr),
    .ring_full_i       (ring_full),
    .mem_err_valid_i   (mem_err_valid),
    .mem_err_write_i   (mem_err_write),
    .mem_err_client_i  (mem_err_client),
    .mem_err_resp_i    (mem_err_resp),
    .mem_err_addr_i    (mem_err_addr),
    .mem_stat_beats_i  (mem_stat_beats),
    .mem_stat_bursts_i (mem_stat_bursts),
    .mem_stat_active_i (mem_stat_active),
    .mem_idle_i        (mem_idle),
    .sat_count_i       (sat_count),
    .ingress_busy_i    (ingress_busy),
    .dropped_beats_i   (dropped_beats),
    .excess_chirps_i   (excess_chirps),
    .rwin_rd_en_i      (rwin_rd_en),
    .rwin_bank_i       (rwin_bank),
    .rwin_addr_i       (rwin_addr),
    .rwin_data_o       (rwin_data),
    .dwin_rd_en_i      (dwin_rd_en),
    .dwin_bank_i       (dwin_bank),
    .dwin_addr_i       (dwin_addr),
    .dwin_data_o       (dwin_data),
    .cal_rd_en_i       (cal_rd_en),
    .cal_bank_i        (cal_bank),
    .cal_addr_i        (cal_addr),
    .cal_data_o        (cal_data),
    .map_rd_en_i       (map_rd_en),
    .map_bank_i        (map_bank),
    .map_addr_i        (map_addr),
    .map_data_o        (map_data)
  );

  // CHECKING
  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic void check_eq(logic [63:0] actual, logic [63:0] expected, string what);
    check(actual === expected, $sformatf("%s: got 0x%0h, expected 0x%0h", what, actual, expected));
  endfunction

  // Inputs change one time unit after a rising edge, outputs are sampled at
  // the falling edge.
  task automatic next_cycle();
      @(posedge clk);
    #1;
  endtask

  task automatic sample();
      @(negedge clk);
  endtask

  // APB HOST
  logic [31:0] apb_rdata;
  bit          apb_err;
  int unsigned apb_waits;
  int unsigned apb_done_cycle;

  // A single driver process keeps the transfer code out of every call site.
  typedef struct {
    bit          write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic [3:0]  strb;
  } apb_request_t;

  apb_request_t apb_queue[$];
  event         apb_done;

  initial begin
    apb_request_t request;
    forever begin
      wait (apb_queue.size() != 0);
      request = apb_queue.pop_front();
      next_cycle();
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = request.write;
      paddr   = request.addr;
      pwdata  = request.write ? request.wdata : 32'hDEAD_BEEF;
      pstrb   = request.write ? request.strb : 4'h0;
      next_cycle();
      penable   = 1'b1;
      apb_waits = 0;
      forever begin
        sample();
        if (pready) begin
          break;
        end
        check(!pslverr, "PSLVERR without PREADY");
        apb_waits++;
        next_cycle();
      end
      apb_rdata      = prdata;
      apb_err        = pslverr;
      apb_done_cycle = cycle;
      next_cycle();
      psel    = 1'b0;
      penable = 1'b0;
      ->apb_done;
    end
  end

  task automatic apb(bit write, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb = 4'hF);
    apb_queue.push_back('{write: write, addr: addr, wdata: wdata, strb: strb});
    @(apb_done);
  endtask

  task automatic write_ok(logic [15:0] addr, logic [31:0] data);
      apb(1'b1, addr, data);
    check(!apb_err, $sformatf("write 0x%03h refused", addr));
  endtask

  task automatic write_refused(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
      apb(1'b1, addr, data, strb);
    check(apb_err, $sformatf("write 0x%03h not refused", addr));
  endtask

  task automatic read_expect(logic [15:0] addr, logic [31:0] expected);
      apb(1'b0, addr, '0);
    check(!apb_err, $sformatf("read 0x%03h refused", addr));
    check_eq(apb_rdata, expected, $sformatf("read 0x%03h", addr));
  endtask

  task automatic read_value(logic [15:0] addr, output logic [31:0] value);
      apb(1'b0, addr, '0);
    check(!apb_err, $sformatf("read 0x%03h refused", addr));
    value = apb_rdata;
  endtask

  task automatic read_refused(logic [15:0] addr);
      apb(1'b0, addr, '0);
    check(apb_err, $sformatf("read 0x%03h not refused", addr));
    check_eq(apb_rdata, 0, $sformatf("data of refused read 0x%03h", addr));
  endtask

  // RESET
  task automatic reset_dut();
      next_cycle();
    rst_n = 1'b0;
    repeat (3) next_cycle();
    rst_n = 1'b1;
  endtask

  // FRAME REQUEST PIPELINE
  // Tests raise frame_beat in the cycle of a frame-start beat. The ingress
  // stages follow it, so the request comes FRAME_REQ_LATENCY cycles later.
  always @(posedge clk) begin
    frame_start_next <= frame_beat;
    frame_start      <= frame_start_next;
  end

  // UNIT-SIDE EVENTS, ONE CYCLE EACH
  // A request stands for a frame-start beat in the first cycle after the call
  task automatic pulse_start(output bit granted, output bit slot, output logic [15:0] number,
                             output profile_t prof);
      next_cycle();
    frame_beat = 1'b1;
    next_cycle();
    frame_beat = 1'b0;
    repeat (FRAME_REQ_LATENCY - 1) next_cycle();
    sample();
    granted = frame_grant;
    slot    = frame_slot;
    number  = frame_num;
    prof    = frame_prof;
    next_cycle();
  endtask

  task automatic pulse_abort(bit slot, abort_reason_t reason = '{overflow: 1'b0, early_start: 1'b1},
                            err_flags_t flags = '0);
      next_cycle();
    frame_abort        = 1'b1;
    frame_abort_slot   = slot;
    frame_abort_reason = reason;
    frame_abort_flags  = flags;
    next_cycle();
    frame_abort        = 1'b0;
    frame_abort_reason = '0;
    frame_abort_flags  = '0;
  endtask

  task automatic pulse_abort_done(bit slot);
      next_cycle();
    abort_done      = 1'b1;
    abort_done_slot = slot;
    next_cycle();
    abort_done = 1'b0;
  endtask

  task automatic pulse_front_done(bit slot);
      next_cycle();
    front_done      = 1'b1;
    front_done_slot = slot;
    next_cycle();
    front_done = 1'b0;
  endtask

  task automatic pulse_wm(bit slot, int unsigned count);
      next_cycle();
    wm_valid = 1'b1;
    wm_slot  = slot;
    wm_count = (RANGE_W + 1)'(count);
    next_cycle();
    wm_valid = 1'b0;
  endtask

  task automatic pulse_snap_done(bit slot);
      next_cycle();
    snap_done      = 1'b1;
    snap_done_slot = slot;
    next_cycle();
    snap_done = 1'b0;
  endtask

  task automatic pulse_hdr_done(bit slot);
      next_cycle();
    hdr_done      = 1'b1;
    hdr_done_slot = slot;
    next_cycle();
    hdr_done = 1'b0;
  endtask

  task automatic take_doppler(bit expected_slot);
      next_cycle();
    dop_frame_ready = 1'b1;
    sample();
    check(dop_frame_valid, "no Doppler offer");
    check_eq(dop_frame_slot, expected_slot, "Doppler offer slot");
    next_cycle();
    dop_frame_ready = 1'b0;
  endtask

  // Abort a frame that holds a slot and let its writes drain
  task automatic drain_slot(bit slot, abort_reason_t reason = '{overflow: 1'b0, early_start: 1'b1},
                           err_flags_t flags = '0);
      pulse_abort(slot, reason, flags);
    pulse_abort_done(slot);
  endtask

  // PROFILES AND REGIONS
  function automatic profile_words_t make_profile(int unsigned n_log2, int unsigned l_log2,
                                                  int unsigned banks = 0, int unsigned seed = 0);
    profile_words_t words;
    words[0] = 32'(n_log2) | (32'(l_log2) << 4);
    words[1] = 32'h155 ^ seed;
    words[2] = 32'hA5 ^ seed;
    words[3] = 32'h0003_0A15;
    words[4] = 32'h3;
    // CA, gd 2, td 8, gr 1, tr 4
    words[5] = 32'h0108_0201;
    words[6] = 32'h0000_0804;
    words[7] = 32'h0180_0300 + seed;
    words[8] = 32'(banks);
    words[9] = 32'h0008_2001;
    words[10] = 32'h40;
    words[11] = 32'h1234_0001;
    words[12] = 32'h0100;
    for (int k = 0; k < PROFILE_WORDS; k++) begin
      words[k] &= PROFILE_MASK[k];
    end
    return words;
  endfunction

  function automatic regions_t make_regions();
    regions_t regions;
    logic [31:0] cube_span;
    cube_span              = 32'(NUM_VCH * 4) << ($clog2(RANGE_MAX) + 8);
    regions.cube_base[0]   = 40'h01_0000_0000;
    regions.cube_base[1]   = 40'h02_0000_0000;
    regions.cube_size      = cube_span;
    regions.power_base[0]  = 40'h03_0000_0000;
    regions.power_base[1]  = 40'h03_1000_0000;
    regions.power_size     = 32'(4) << ($clog2(RANGE_MAX) + 8);
    regions.ring_base      = 40'h04_0000_0000;
    regions.ring_size      = 32'h0010_0000;
    return regions;
  endfunction

  // Layout of the profile registers, from the register map
  function automatic profile_t profile_of(profile_words_t words);
    profile_t prof;
    prof                  = '0;
    prof.n_log2           = words[0][3:0];
    prof.l_log2           = words[0][7:4];
    prof.compress         = words[0][8];
    prof.range_scale      = words[1][9:0];
    prof.doppler_scale    = words[2][7:0];
    prof.az_scale         = words[3][5:0];
    prof.el_scale         = words[3][11:8];
    prof.peak_ratio_shift = words[3][20:16];
    prof.power_shift      = words[4][4:0];
    prof.cfar_doppler_en  = words[5][0];
    prof.cfar_range_en    = words[5][1];
    prof.cfar_peak_en     = words[5][2];
    prof.cfar_mode        = cfar_mode_e'(words[5][5:4]);
    prof.cfar_gd          = words[5][10:8];
    prof.cfar_td          = words[5][20:16];
    prof.cfar_gr          = words[5][26:24];
    prof.cfar_tr          = words[6][4:0];
    prof.cfar_os_k        = words[6][13:8];
    prof.cfar_alpha_d     = words[7][15:0];
    prof.cfar_alpha_r     = words[7][31:16];
    prof.rwin_bank        = words[8][0];
    prof.dwin_bank        = words[8][1];
    prof.cal_bank         = words[8][2];
    prof.map_bank         = words[8][3];
    prof.repair_en        = words[9][0];
    prof.repair_thresh    = words[9][15:8];
    prof.repair_taper     = words[9][21:16];
    prof.repair_max_burst = words[10][9:0];
    prof.tdm_en           = words[11][0];
    prof.tdm_step         = words[11][31:16];
    prof.chirp_timeout    = words[12][15:0];
    return prof;
  endfunction

  // Grant rule of the specification
  function automatic bit reference_valid(profile_words_t words, regions_t regions);
    longint unsigned n_log2 = words[0][3:0];
    longint unsigned l_log2 = words[0][7:4];
    longint unsigned n = longint'(1) << n_log2;
    longint unsigned l = longint'(1) << l_log2;
    longint unsigned gd = words[5][10:8];
    longint unsigned td = words[5][20:16];
    longint unsigned gr = words[5][26:24];
    longint unsigned tr = words[6][4:0];
    longint unsigned mode = words[5][5:4];
    longint unsigned range_en = words[5][1];
    longint unsigned os_k = words[6][13:8];
    longint unsigned sample_bytes = words[0][8] ? 2 : 4;
    longint unsigned start[5];
    longint unsigned stop[5];
    bit ok = 1'b1;

    ok &= (n_log2 >= 7) && (n_log2 <= $clog2(RANGE_MAX));
    ok &= (l_log2 >= 5) && (l_log2 <= 8);
    ok &= (2 * (gd + td) + 1 <= l) && (td >= 1) && (gd <= 4) && (td <= 16);
    ok &= (gr <= 4) && (tr <= 16) && (2 * (gr + tr) + 1 <= n);
    ok &= mode != 3;
    ok &= !range_en || ((tr >= 1) && (os_k >= 1) && (os_k <= 2 * tr));

    start = '{regions.cube_base[0], regions.cube_base[1], regions.power_base[0],
              regions.power_base[1], regions.ring_base};
    stop = '{start[0] + regions.cube_size, start[1] + regions.cube_size,
             start[2] + regions.power_size, start[3] + regions.power_size,
             start[4] + regions.ring_size};
    for (int k = 0; k < 5; k++) begin
      ok &= (start[k] % 4096) == 0;
      ok &= stop[k] <= (longint'(1) << 40);
      for (int j = k + 1; j < 5; j++) begin
        ok &= (stop[k] <= start[j]) || (stop[j] <= start[k]);
      end
    end
    ok &= (regions.cube_size % 4096 == 0) && (regions.power_size % 4096 == 0);
    ok &= (regions.ring_size % 32 == 0) && (regions.ring_size >= RING_MIN);
    ok &= n * l * NUM_VCH * sample_bytes <= longint'(regions.cube_size);
    ok &= n * l * 4 <= longint'(regions.power_size);
    return ok;
  endfunction

  task automatic write_regions(regions_t regions);
      for (int s = 0; s < 2; s++) begin
      write_ok(CUBE0_BASE_LO + 16'(8 * s), regions.cube_base[s][31:0]);
      write_ok(CUBE0_BASE_LO + 16'(8 * s + 4), 32'(regions.cube_base[s][39:32]));
      write_ok(POWER0_BASE_LO + 16'(8 * s), regions.power_base[s][31:0]);
      write_ok(POWER0_BASE_LO + 16'(8 * s + 4), 32'(regions.power_base[s][39:32]));
    end
    write_ok(CUBE_SIZE, regions.cube_size);
    write_ok(POWER_SIZE, regions.power_size);
    write_ok(RING_BASE_LO, regions.ring_base[31:0]);
    write_ok(RING_BASE_LO + 16'h4, 32'(regions.ring_base[39:32]));
    write_ok(RING_SIZE, regions.ring_size);
  endtask

  task automatic write_staging(profile_words_t words);
      for (int k = 0; k < PROFILE_WORDS; k++) begin
      write_ok(STAGING + 16'(4 * k), words[k]);
    end
  endtask

  // Halt, load regions and profile, then commit and enable
  task automatic configure(profile_words_t words, regions_t regions);
      write_ok(CTRL, 32'h0);
    write_regions(regions);
    write_staging(words);
    write_ok(CTRL, CTRL_ENABLE | CTRL_COMMIT);
  endtask

  // One cycle after the last event, to let the state register take it
  task automatic expect_slot_states(slot_state_e slot0, slot_state_e slot1, string what);
      next_cycle();
    sample();
    check_eq(u_dut.slot_state[0], slot0, {what, ": slot 0 state"});
    check_eq(u_dut.slot_state[1], slot1, {what, ": slot 1 state"});
  endtask

  `include "sgr_regs_tb.svh"
  `include "ctrl_tests.svh"
  `include "ctrl_status_tests.svh"
  `include "ctrl_race_tests.svh"
  `include "ctrl_compress_tests.svh"
  `include "ctrl_ddm_tests.svh"

  // MAIN
  initial begin
    string test;
    void'($urandom(32'd20261220));
    if (!$value$plusargs("test=%s", test)) begin
      $fatal(1, "TEST FAILED no +test given");
    end

    unique case (test)
      "regs":        test_regs();
      "commit_race": test_commit_race();
      "request_race": test_request_race();
      "region_race": test_region_race();
      "table_race":  test_table_race();
      "size_race":   test_size_race();
      "commit_at_beat": test_commit_at_beat();
      "grant":       test_grant();
      "slots":       test_slots();
      "tables":      test_tables();
      "table_share": test_table_share();
      "regmap":      test_regmap();
      "errors":      test_errors();
      "status_only": test_status_only();
      "ecc":         test_ecc();
      "counters":    test_counters();
      "compress":    test_compress();
      "ddm":         test_ddm();
      default:       $fatal(1, "TEST FAILED unknown test %s", test);
    endcase

    repeat (4) next_cycle();
    if (errors == 0 && checks > 0) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d of %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
