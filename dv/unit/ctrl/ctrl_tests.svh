// REGISTERS
task automatic test_regs();
  logic [31:0] build_value;
  logic [31:0] value;
  logic [15:0] unmapped[$];
  logic [15:0] read_only[$];
  regions_t    regions;

  build_value = {4'd0, 4'(NUM_TX), 4'd0, 4'($clog2(LIST_DEPTH)), 4'd0, 4'($clog2(RANGE_MAX)), 3'd0,
                 5'(NUM_RX)};

  // Transfer held through reset completes after it
  next_cycle();
  rst_n   = 1'b0;
  psel    = 1'b1;
  penable = 1'b0;
  pwrite  = 1'b0;
  paddr   = ID;
  next_cycle();
  penable = 1'b1;
  repeat (4) begin
    sample();
    check(!pready, "PREADY while in reset");
    next_cycle();
  end
  rst_n = 1'b1;
  sample();
  check(!pready, "PREADY in the first cycle after reset for a transfer set up in reset");
  next_cycle();
  sample();
  check(pready && !pslverr, "transfer set up in reset not completed");
  check_eq(prdata, ID_RELEASE, "ID of a transfer set up in reset");
  next_cycle();
  psel    = 1'b0;
  penable = 1'b0;

  // Setup in the first cycle after reset, a write and then a read
  next_cycle();
  rst_n = 1'b0;
  repeat (2) next_cycle();
  rst_n   = 1'b1;
  psel    = 1'b1;
  penable = 1'b0;
  pwrite  = 1'b1;
  paddr   = IRQ_ENABLE;
  pwdata  = 32'h5;
  pstrb   = 4'hF;
  next_cycle();
  penable = 1'b1;
  sample();
  check(pready && !pslverr, "write set up in the first cycle after reset");
  next_cycle();
  psel    = 1'b0;
  penable = 1'b0;
  read_expect(IRQ_ENABLE, 32'h5);
  check_eq(apb_waits, 0, "register read wait states");

  // Reserved bits read 0
  write_ok(IRQ_ENABLE, '1);
  read_expect(IRQ_ENABLE, 32'h7);
  write_ok(RING_RD_PTR, '1);
  read_expect(RING_RD_PTR, '1);
  for (logic [15:0] addr = CUBE0_BASE_LO; addr <= RING_SIZE; addr += 4) begin
    write_ok(addr, '1);
  end
  for (int s = 0; s < 2; s++) begin
    read_expect(CUBE0_BASE_LO + 16'(8 * s), '1);
    read_expect(CUBE0_BASE_LO + 16'(8 * s + 4), 32'hFF);
    read_expect(POWER0_BASE_LO + 16'(8 * s), '1);
    read_expect(POWER0_BASE_LO + 16'(8 * s + 4), 32'hFF);
  end
  read_expect(CUBE_SIZE, '1);
  read_expect(POWER_SIZE, '1);
  read_expect(RING_BASE_LO, '1);
  read_expect(RING_BASE_LO + 4, 32'hFF);
  read_expect(RING_SIZE, '1);
  for (int k = 0; k < PROFILE_WORDS; k++) begin
    write_ok(STAGING + 16'(4 * k), '1);
    read_expect(STAGING + 16'(4 * k), PROFILE_MASK[k]);
  end
  write_ok(CTRL, '1);
  read_expect(CTRL, CTRL_ENABLE);
  for (int k = 0; k < PROFILE_WORDS; k++) begin
    read_expect(COMMITTED + 16'(4 * k), PROFILE_MASK[k]);
  end
  write_ok(IRQ_STATUS, '1);
  read_expect(IRQ_STATUS, '0);
  write_ok(ERR_STATUS, '1);
  read_expect(ERR_STATUS, '0);

  // Reset values
  reset_dut();
  read_expect(ID, ID_RELEASE);
  read_expect(BUILD, build_value);
  read_expect(CTRL, '0);
  read_expect(STATUS, 32'h1);
  for (logic [15:0] addr = IRQ_STATUS; addr <= EXCESS_CHIRPS; addr += 4) begin
    read_expect(addr, '0);
  end
  dropped_beats = 32'h1234_5678;
  excess_chirps = 32'h9abc_def0;
  read_expect(DROPPED_BEATS, 32'h1234_5678);
  read_expect(EXCESS_CHIRPS, 32'h9abc_def0);
  dropped_beats = '0;
  excess_chirps = '0;
  for (logic [15:0] addr = CUBE0_BASE_LO; addr <= RING_SIZE; addr += 4) begin
    read_expect(addr, '0);
  end
  for (int k = 0; k < PROFILE_WORDS; k++) begin
    read_expect(STAGING + 16'(4 * k), '0);
    read_expect(COMMITTED + 16'(4 * k), '0);
  end
  for (int c = 0; c < NUM_STATS; c++) begin
    for (int j = 0; j < 3; j++) begin
      read_expect(MEM_STATS + 16'(16 * c + 4 * j), '0);
    end
  end
  for (int x = 0; x < NUM_RX; x++) begin
    read_expect(ADC_SAT + 16'(4 * x), '0);
  end
  check_eq({ring_base, ring_size, ring_rd_ptr}, '0, "ring outputs after reset");
  check_eq(irq, 1'b0, "irq after reset");

  // Byte address bits [1:0] are ignored
  read_expect(ID + 16'h3, ID_RELEASE);
  write_ok(IRQ_ENABLE + 16'h2, 32'h2);
  read_expect(IRQ_ENABLE, 32'h2);

  // Unmapped addresses
  unmapped = '{16'h09C, 16'h0AC, 16'h0FC, 16'h140, 16'h17C, 16'h1C0, 16'h1FC, 16'h20C, 16'h21C,
               16'h200 + 16'(16 * NUM_STATS), 16'h2FC, 16'h300 + 16'(4 * NUM_RX), 16'h3FC,
               16'h400, 16'h1000, 16'h3FFC, 16'h7800, 16'h7FFC, 16'h8000, 16'hFFFC};
  foreach (unmapped[i]) begin
    read_refused(unmapped[i]);
    write_refused(unmapped[i], '1);
  end

  // Read-only registers refuse writes and keep their value
  read_only = '{ID, BUILD, STATUS, FRAME_NUM, FRAMES_DONE, FRAMES_DROPPED, FRAMES_ABORTED,
                LAST_DONE, RING_WR_PTR, AXI_ERR_COUNT, AXI_ERR_INFO, AXI_ERR_ADDR_LO,
                AXI_ERR_ADDR_HI, DROPPED_BEATS, EXCESS_CHIRPS, MEM_STATS, MEM_STATS + 16'h48,
                ADC_SAT, ADC_SAT + 16'(4 * (NUM_RX - 1))};
  for (int k = 0; k < PROFILE_WORDS; k++) begin
    read_only.push_back(COMMITTED + 16'(4 * k));
  end
  foreach (read_only[i]) begin
    read_value(read_only[i], value);
    write_refused(read_only[i], ~value);
    read_expect(read_only[i], value);
  end

  // Writes without every byte strobe
  write_refused(IRQ_ENABLE, 32'h7, 4'h7);
  write_refused(IRQ_ENABLE, 32'h7, 4'h0);
  read_expect(IRQ_ENABLE, 32'h2);
  write_refused(STAGING, 32'h57, 4'hE);
  read_expect(STAGING, '0);
  write_refused(CUBE_SIZE, 32'h1000, 4'h1);
  read_expect(CUBE_SIZE, '0);

  // Region registers only while halted and idle
  write_ok(CTRL, CTRL_ENABLE);
  write_refused(CUBE_SIZE, 32'h1000);
  write_refused(RING_BASE_LO, 32'h1000);
  write_ok(CTRL, 32'h0);
  ingress_busy = 1'b1;
  read_expect(STATUS, 32'h40);
  write_refused(CUBE_SIZE, 32'h1000);
  ingress_busy = 1'b0;
  mem_idle     = 1'b0;
  read_expect(STATUS, 32'h0);
  write_refused(CUBE_SIZE, 32'h1000);
  read_expect(CUBE_SIZE, '0);
  mem_idle = 1'b1;
  write_ok(CUBE_SIZE, 32'h1000);
  read_expect(CUBE_SIZE, 32'h1000);

  // Ring pointers and ring status
  regions = make_regions();
  write_regions(regions);
  check_eq(ring_base, regions.ring_base, "ring base output");
  check_eq(ring_size, regions.ring_size, "ring size output");
  write_ok(RING_RD_PTR, 32'h8000_0120);
  check_eq(ring_rd_ptr, 32'h8000_0120, "ring read pointer output");
  read_expect(RING_RD_PTR, 32'h8000_0120);
  ring_wr_ptr = 32'h8000_0040;
  read_expect(RING_WR_PTR, 32'h8000_0040);
  ring_wr_ptr = 32'h0000_0260;
  read_expect(RING_WR_PTR, 32'h0000_0260);
  ring_full = 1'b1;
  read_expect(STATUS, 32'h21);
  ring_full = 1'b0;
  write_ok(CTRL, CTRL_ENABLE);
  write_ok(RING_RD_PTR, 32'h0000_0300);
  read_expect(RING_RD_PTR, 32'h0000_0300);
  check_eq(ring_rd_ptr, 32'h0000_0300, "ring read pointer written while enabled");
  write_ok(CTRL, 32'h0);

  // Memory port counters after a snapshot, saturation counts pass through
  for (int c = 0; c < NUM_STATS; c++) begin
    mem_stat_beats[c]  = 32'h1000_0000 + 32'(c);
    mem_stat_bursts[c] = 32'h2000_0000 + 32'(c);
    mem_stat_active[c] = 32'h3000_0000 + 32'(c);
  end
  for (int x = 0; x < NUM_RX; x++) begin
    sat_count[x] = 16'h0100 + 16'(x);
  end
  write_ok(MEM_STAT_CTRL, 32'h1);
  for (int c = 0; c < NUM_STATS; c++) begin
    read_expect(MEM_STATS + 16'(16 * c), 32'h1000_0000 + 32'(c));
    read_expect(MEM_STATS + 16'(16 * c + 4), 32'h2000_0000 + 32'(c));
    read_expect(MEM_STATS + 16'(16 * c + 8), 32'h3000_0000 + 32'(c));
  end
  for (int x = 0; x < NUM_RX; x++) begin
    read_expect(ADC_SAT + 16'(4 * x), 32'h0100 + 32'(x));
  end

  // AXI error log keeps the last error and counts all
  write_ok(IRQ_ENABLE, 32'h0);
  next_cycle();
  mem_err_valid  = 1'b1;
  mem_err_write  = 1'b1;
  mem_err_client = 3'd2;
  mem_err_resp   = 2'd2;
  mem_err_addr   = 40'hAB_CDEF_0120;
  next_cycle();
  mem_err_valid = 1'b0;
  read_expect(AXI_ERR_INFO, (32'd1 << 5) | (32'd2 << 2) | 32'd2);
  read_expect(AXI_ERR_ADDR_HI, 32'hAB);
  next_cycle();
  mem_err_valid  = 1'b1;
  mem_err_write  = 1'b0;
  mem_err_client = 3'd4;
  mem_err_resp   = 2'd3;
  mem_err_addr   = 40'h12_3456_7800;
  next_cycle();
  mem_err_valid = 1'b0;
  read_expect(AXI_ERR_COUNT, 32'd2);
  read_expect(AXI_ERR_INFO, (32'd4 << 2) | 32'd3);
  read_expect(AXI_ERR_ADDR_LO, 32'h3456_7800);
  read_expect(AXI_ERR_ADDR_HI, 32'h12);
  read_expect(ERR_STATUS, 32'h40);
  read_expect(IRQ_STATUS, 32'h4);
  check_eq(irq, 1'b0, "irq while disabled");

  // Interrupt output follows status and enable
  write_ok(IRQ_ENABLE, 32'h4);
  check_eq(irq, 1'b1, "irq with ERROR enabled");
  write_ok(IRQ_STATUS, 32'h3);
  check_eq(irq, 1'b1, "irq after clearing other bits");
  write_ok(IRQ_STATUS, 32'h4);
  check_eq(irq, 1'b0, "irq after clearing ERROR");
  read_expect(IRQ_STATUS, '0);
  write_ok(ERR_STATUS, 32'h40);
  read_expect(ERR_STATUS, '0);
endtask

// COMMIT AGAINST A FRAME REQUEST
// The offset is the access cycle of the CTRL write that commits less the
// cycle of the frame-start beat that the request stands for.
task automatic commit_race(profile_words_t staged, int offset, bit expect_grant,
                           profile_t expect_prof, string what);
  bit          granted;
  bit          slot;
  logic [15:0] number;
  profile_t    prof;
  int unsigned beat_cycle;

  write_staging(staged);
  fork
    begin
      repeat (offset + 2) next_cycle();
      apb(1'b1, CTRL, CTRL_ENABLE | CTRL_COMMIT);
    end
    begin
      repeat (3) next_cycle();
      beat_cycle = cycle + 1;
      pulse_start(granted, slot, number, prof);
    end
  join
  check(!apb_err, {what, ": commit refused"});
  check_eq(apb_done_cycle - beat_cycle, 32'(offset), {what, ": commit placement"});
  check_eq(granted, expect_grant, {what, ": grant"});
  if (granted) begin
    check_eq(prof, expect_prof, {what, ": profile at the request"});
    sample();
    check_eq(ctx[slot].prof, expect_prof, {what, ": profile in the slot context"});
    drain_slot(slot);
  end
endtask

typedef struct {
  profile_words_t staged;
  int             offset;
  bit             expect_grant;
  profile_t       expect_prof;
  string          name;
} race_t;

function automatic race_t race(profile_words_t staged, int offset, bit expect_grant,
                               profile_t expect_prof, string name);
  return '{staged, offset, expect_grant, expect_prof, name};
endfunction

task automatic test_commit_race();
  race_t          races[$];
  regions_t       regions;
  profile_words_t first;
  profile_words_t second;
  profile_words_t invalid;
  int             request;

  regions = make_regions();
  first   = make_profile(7, 5, 4'h0, 1);
  second  = make_profile(8, 6, 4'hF, 2);
  invalid = make_profile(6, 6, 4'h3, 3);
  request = FRAME_REQ_LATENCY;

  reset_dut();
  configure(first, regions);

  // Profile as committed before the beat
  races.push_back(race(second, request + 1, 1'b1, profile_of(first),
                       "commit one cycle after the request"));
  races.push_back(race(first, request, 1'b1, profile_of(second), "commit in the request cycle"));
  races.push_back(race(second, 1, 1'b1, profile_of(first), "commit one cycle after the beat"));
  races.push_back(race(first, 0, 1'b1, profile_of(second), "commit in the beat cycle"));
  races.push_back(race(second, -1, 1'b1, profile_of(second), "commit one cycle before the beat"));
  races.push_back(race(first, -2, 1'b1, profile_of(first), "commit two cycles before the beat"));

  // Validity follows the same set as the profile
  races.push_back(race(invalid, 0, 1'b1, profile_of(first), "invalid commit in the beat cycle"));
  races.push_back(race(first, 0, 1'b0, profile_of(first), "valid commit over invalid, beat cycle"));
  races.push_back(race(invalid, -1, 1'b0, profile_of(invalid),
                       "invalid commit one cycle before the beat"));
  races.push_back(race(first, -1, 1'b1, profile_of(first),
                       "valid commit one cycle before the beat"));
  races.push_back(race(invalid, 1, 1'b1, profile_of(first),
                       "invalid commit one cycle after the beat"));
  races.push_back(race(first, request, 1'b0, profile_of(first),
                       "valid commit over invalid in the request cycle"));
  foreach (races[i]) begin
    commit_race(races[i].staged, races[i].offset, races[i].expect_grant, races[i].expect_prof,
                races[i].name);
  end
  read_expect(FRAMES_DROPPED, 32'd3);
  read_expect(ERR_STATUS, (32'(1) << ERR_INVALID) | (32'(1) << ERR_ABORT_EARLY_START));
  read_expect(FRAMES_DONE, '0);
endtask

// GRANT AND REFUSAL
// A value from the legal range seven times in eight, otherwise from the
// whole field.
function automatic int unsigned pick(int unsigned low, int unsigned high, int unsigned wide_low,
                                     int unsigned wide_high);
  if ($urandom_range(7, 0) != 0) begin
    return $urandom_range(high, low);
  end
  return $urandom_range(wide_high, wide_low);
endfunction

task automatic expect_request(profile_words_t words, regions_t regions, bit expected,
                              string what);
  bit          granted;
  bit          slot;
  logic [15:0] number;
  profile_t    prof;
  logic [31:0] dropped;
  logic [31:0] frame_count;

  check_eq(reference_valid(words, regions), expected, {what, ": reference rule"});
  read_value(FRAMES_DROPPED, dropped);
  configure(words, regions);
  pulse_start(granted, slot, number, prof);
  check_eq(granted, expected, {what, ": grant"});
  if (granted) begin
    read_expect(FRAME_NUM, 32'(number));
    drain_slot(slot);
    read_expect(FRAMES_DROPPED, dropped);
    read_expect(ERR_STATUS, 32'(1) << ERR_ABORT_EARLY_START);
  end else begin
    read_expect(FRAMES_DROPPED, dropped + 1);
    read_expect(ERR_STATUS, 32'(1) << ERR_INVALID);
  end
  write_ok(ERR_STATUS, '1);
  write_ok(IRQ_STATUS, '1);
endtask

typedef struct {
  profile_words_t words;
  regions_t       regions;
  bit             expected;
  string          name;
} request_t;

function automatic request_t request(profile_words_t words, regions_t regions, bit expected,
                                     string name);
  return '{words, regions, expected, name};
endfunction

task automatic test_grant();
  request_t       requests[$];
  regions_t       regions;
  regions_t       bad_regions;
  profile_words_t valid;
  profile_words_t words;
  bit             granted;
  bit             slot;
  logic [15:0]    number;
  logic [15:0]    next_number;
  profile_t       prof;
  logic [31:0]    cube_span;
  int unsigned    expected_dropped;
  int unsigned    granted_count;

  regions = make_regions();
  valid   = make_profile($clog2(RANGE_MAX), 8, 4'h5, 7);
  reset_dut();
  write_ok(IRQ_ENABLE, 32'h7);

  // Refused while disabled
  write_regions(regions);
  write_staging(valid);
  write_ok(CTRL, CTRL_COMMIT);
  pulse_start(granted, slot, number, prof);
  check(!granted, "grant while disabled");
  read_expect(FRAMES_DROPPED, 32'd1);
  read_expect(ERR_STATUS, 32'(1) << ERR_DISABLED);
  read_expect(IRQ_STATUS, 32'h6);
  check_eq(irq, 1'b1, "irq after a refusal");
  read_expect(FRAME_NUM, '0);
  write_ok(ERR_STATUS, '1);
  write_ok(IRQ_STATUS, '1);
  check_eq(irq, 1'b0, "irq after clearing");

  // Every reason that holds sets its bit
  words    = valid;
  words[0] = 32'h86;
  write_staging(words);
  write_ok(CTRL, CTRL_COMMIT);
  pulse_start(granted, slot, number, prof);
  check(!granted, "grant while disabled with an invalid profile");
  read_expect(ERR_STATUS, (32'(1) << ERR_DISABLED) | (32'(1) << ERR_INVALID));
  write_ok(ERR_STATUS, '1);

  // No free slot
  write_staging(valid);
  write_ok(CTRL, CTRL_ENABLE | CTRL_COMMIT);
  pulse_start(granted, slot, number, prof);
  check(granted && !slot && number == 0, "first frame takes slot 0 as number 0");
  pulse_start(granted, slot, number, prof);
  check(granted && slot && number == 1, "second frame takes slot 1 as number 1");
  expect_slot_states(SLOT_FRONT, SLOT_FRONT, "two frames");
  read_expect(STATUS, 32'h0A);
  pulse_start(granted, slot, number, prof);
  check(!granted, "grant without a free slot");
  read_expect(ERR_STATUS, 32'(1) << ERR_NO_SLOT);
  read_expect(FRAMES_DROPPED, 32'd3);
  read_expect(FRAME_NUM, 32'd1);
  drain_slot(1'b1);
  pulse_start(granted, slot, number, prof);
  check(granted && slot && number == 2, "refused frames take no number");
  drain_slot(1'b0);
  drain_slot(1'b1);
  write_ok(ERR_STATUS, '1);
  write_ok(IRQ_STATUS, '1);

  // Profile rules, each broken once, and the limits that still pass
  requests.push_back(request(valid, regions, 1'b1, "valid profile"));
  words = valid;
  words[0] = 32'h86;
  requests.push_back(request(words, regions, 1'b0, "n_log2 6"));
  words[0] = 32'(8 << 4) | 32'($clog2(RANGE_MAX) + 1);
  requests.push_back(request(words, regions, 1'b0, "n_log2 above RANGE_MAX"));
  words[0] = 32'h57;
  requests.push_back(request(words, regions, 1'b1, "n_log2 7 with l_log2 5"));
  words[0] = 32'h47;
  requests.push_back(request(words, regions, 1'b0, "l_log2 4"));
  words[0] = 32'h97;
  requests.push_back(request(words, regions, 1'b0, "l_log2 9"));
  words = valid;
  words[5] = 32'h0100_0401;
  requests.push_back(request(words, regions, 1'b0, "cfar_td 0"));
  words[5] = 32'h0111_0401;
  requests.push_back(request(words, regions, 1'b0, "cfar_td 17"));
  words[5] = 32'h0110_0401;
  requests.push_back(request(words, regions, 1'b1, "cfar_td 16 with cfar_gd 4"));
  words[5] = 32'h0101_0501;
  requests.push_back(request(words, regions, 1'b0, "cfar_gd 5"));
  words[5] = 32'h0501_0001;
  requests.push_back(request(words, regions, 1'b0, "cfar_gr 5"));
  words[5] = 32'h0101_0031;
  requests.push_back(request(words, regions, 1'b0, "cfar_mode 3"));
  words[5] = 32'h0101_0021;
  requests.push_back(request(words, regions, 1'b1, "cfar_mode 2"));
  words = valid;
  words[6] = 32'h11;
  requests.push_back(request(words, regions, 1'b0, "cfar_tr 17"));
  words[6] = 32'h10;
  requests.push_back(request(words, regions, 1'b1, "cfar_tr 16"));

  // Ordered-statistic rank, only with the range test on
  words = valid;
  words[5] = 32'h0108_0203;
  words[6] = 32'h0804;
  requests.push_back(request(words, regions, 1'b1, "cfar_os_k 8 of cfar_tr 4"));
  words[6] = 32'h0904;
  requests.push_back(request(words, regions, 1'b0, "cfar_os_k 9 of cfar_tr 4"));
  words[6] = 32'h0004;
  requests.push_back(request(words, regions, 1'b0, "cfar_os_k 0"));
  words[6] = 32'h0100;
  requests.push_back(request(words, regions, 1'b0, "cfar_tr 0 with the range test"));
  words[6] = 32'h0101;
  requests.push_back(request(words, regions, 1'b1, "cfar_tr 1 with cfar_os_k 1"));
  words[6] = 32'h2110;
  requests.push_back(request(words, regions, 1'b0, "cfar_os_k 33 of cfar_tr 16"));
  words[6] = 32'h2010;
  requests.push_back(request(words, regions, 1'b1, "cfar_os_k 32 of cfar_tr 16"));
  words[5] = 32'h0108_0201;
  words[6] = 32'h0000;
  requests.push_back(request(words, regions, 1'b1, "cfar_tr 0 and cfar_os_k 0 without the range test"));
  words[0] = 32'h58;
  words[5] = 32'h010B_0401;
  requests.push_back(request(words, regions, 1'b1, "Doppler window 31 of 32 loops"));
  words[5] = 32'h010C_0401;
  requests.push_back(request(words, regions, 1'b0, "Doppler window 33 of 32 loops"));

  // Region rules, each broken once
  cube_span = 32'(NUM_VCH * 4) << ($clog2(RANGE_MAX) + 8);
  bad_regions = regions;
  bad_regions.cube_base[1] += 40'h800;
  requests.push_back(request(valid, bad_regions, 1'b0, "cube 1 base misaligned"));
  bad_regions = regions;
  bad_regions.power_base[0] += 40'h20;
  requests.push_back(request(valid, bad_regions, 1'b0, "power 0 base misaligned"));
  bad_regions = regions;
  bad_regions.ring_base += 40'h20;
  requests.push_back(request(valid, bad_regions, 1'b0, "ring base misaligned"));
  bad_regions = regions;
  bad_regions.cube_size += 32'h100;
  requests.push_back(request(valid, bad_regions, 1'b0, "cube size not a multiple of 4 KiB"));
  bad_regions = regions;
  bad_regions.power_size += 32'h200;
  requests.push_back(request(valid, bad_regions, 1'b0, "power size not a multiple of 4 KiB"));
  bad_regions = regions;
  bad_regions.ring_size = RING_MIN + 16;
  requests.push_back(request(valid, bad_regions, 1'b0, "ring size not a multiple of 32"));
  bad_regions.ring_size = RING_MIN - 32;
  requests.push_back(request(valid, bad_regions, 1'b0, "ring below the minimum"));
  bad_regions.ring_size = RING_MIN;
  requests.push_back(request(valid, bad_regions, 1'b1, "ring at the minimum"));
  bad_regions = regions;
  bad_regions.cube_size = cube_span - 32'h1000;
  requests.push_back(request(valid, bad_regions, 1'b0, "cube region too small"));
  bad_regions = regions;
  bad_regions.power_size = regions.power_size - 32'h1000;
  requests.push_back(request(valid, bad_regions, 1'b0, "power region too small"));
  bad_regions = regions;
  bad_regions.cube_base[1] = regions.cube_base[0] + 40'(cube_span) - 40'h1000;
  requests.push_back(request(valid, bad_regions, 1'b0, "cube regions overlap"));
  bad_regions.cube_base[1] = regions.cube_base[0] + 40'(cube_span);
  requests.push_back(request(valid, bad_regions, 1'b1, "cube regions touch"));
  bad_regions = regions;
  bad_regions.power_base[1] = regions.cube_base[1] + 40'h1000;
  requests.push_back(request(valid, bad_regions, 1'b0, "power map inside a cube"));
  bad_regions = regions;
  bad_regions.ring_base = regions.power_base[1] - 40'h1000;
  requests.push_back(request(valid, bad_regions, 1'b0, "ring over a power map"));
  bad_regions = regions;
  bad_regions.ring_base = 40'hFF_FFFF_F000;
  requests.push_back(request(valid, bad_regions, 1'b0, "ring past the address space"));
  bad_regions.ring_base = 40'hFF_FFFF_F000 - 40'(regions.ring_size) + 40'h1000;
  requests.push_back(request(valid, bad_regions, 1'b1, "ring ending at the top of the address space"));

  foreach (requests[i]) begin
    expect_request(requests[i].words, requests[i].regions, requests[i].expected,
                   requests[i].name);
  end

  // Random profiles and regions against the rule
  expected_dropped = 0;
  granted_count    = 0;
  read_value(FRAME_NUM, next_number);
  next_number++;
  for (int i = 0; i < 300; i++) begin
    bit expected;
    int which;
    for (int k = 1; k < PROFILE_WORDS; k++) begin
      words[k] = $urandom() & PROFILE_MASK[k];
    end
    words[0]        = 32'(pick(7, $clog2(RANGE_MAX), 0, 15)) | (32'(pick(5, 8, 0, 15)) << 4)
                      | (32'($urandom_range(1, 0)) << 8);
    words[5][5:4]   = 2'(pick(0, 2, 0, 3));
    words[5][10:8]  = 3'(pick(0, 4, 0, 7));
    words[5][20:16] = 5'(pick(1, 16, 0, 31));
    words[5][26:24] = 3'(pick(0, 4, 0, 7));
    words[6][4:0]   = 5'(pick(0, 16, 0, 31));
    words[6][13:8]  = 6'(pick(1, 2 * words[6][4:0] + 1, 0, 63));
    bad_regions = regions;
    which       = $urandom_range(1, 0);
    unique case ($urandom_range(11, 0))
      0: bad_regions.cube_size = 32'($urandom_range(32'h0C00_1000, 32'h0010_0000)) & ~32'hF80;
      1: bad_regions.power_size = 32'($urandom_range(32'h0011_0000, 32'h0001_0000)) & ~32'hFE0;
      2: bad_regions.ring_size = 32'($urandom_range(RING_MIN + 64, RING_MIN - 64)) & ~32'hF;
      3: bad_regions.ring_base = regions.power_base[which]
                                 + 40'($urandom_range(32'h0020_0000, 0) & ~32'hFFF)
                                 - 40'h0010_0000;
      4: bad_regions.cube_base[1] = regions.cube_base[0]
                                    + 40'($urandom_range(32'h0D00_0000, 0) & ~32'hFFF);
      5: bad_regions.power_base[which] += 40'($urandom_range(3, 0) << 10);
      default: ;
    endcase
    expected = reference_valid(words, bad_regions);
    configure(words, bad_regions);
    pulse_start(granted, slot, number, prof);
    check_eq(granted, expected, $sformatf("random request %0d: grant", i));
    if (granted) begin
      check_eq(number, next_number, $sformatf("random request %0d: frame number", i));
      check_eq(prof, profile_of(words), $sformatf("random request %0d: profile", i));
      next_number++;
      granted_count++;
      drain_slot(slot);
    end else begin
      expected_dropped++;
    end
  end
  check(granted_count > 40 && expected_dropped > 40, "random requests cover both outcomes");
  $display("random requests: %0d granted, %0d refused", granted_count, expected_dropped);
endtask

// SLOT LIFE CYCLE
task automatic test_slots();
  regions_t       regions;
  profile_words_t first;
  profile_words_t second;
  bit             granted;
  bit             slot;
  logic [15:0]    number;
  profile_t       prof;
  frame_ctx_t     expected_ctx;
  int unsigned    n_first;
  int unsigned    n_second;
  err_flags_t     flags_a;
  err_flags_t     flags_b;

  regions  = make_regions();
  first    = make_profile(8, 6, 4'h0, 1);
  second   = make_profile(7, 5, 4'hF, 2);
  n_first  = 256;
  n_second = 128;
  reset_dut();
  configure(first, regions);
  write_ok(IRQ_ENABLE, 32'h1);

  // Frame 0 in slot 0
  pulse_start(granted, slot, number, prof);
  check(granted && !slot && number == 0, "frame 0 granted in slot 0");
  expected_ctx = '{prof: profile_of(first), frame: 16'd0, cube_base: regions.cube_base[0],
                   power_base: regions.power_base[0]};
  sample();
  check_eq(ctx[0], expected_ctx, "slot 0 context");
  check_eq({slot_err[0], slot_sat[0], wm[0], dop_done[0]}, '0, "slot 0 progress cleared");
  check(!dop_frame_valid, "Doppler offer of a FRONT slot");
  read_expect(STATUS, 32'h02);

  // Saturation total at the end of the frame
  next_cycle();
  frame_end      = 1'b1;
  frame_end_slot = 1'b0;
  frame_end_sat  = 32'd1234;
  next_cycle();
  frame_end = 1'b0;
  sample();
  check_eq(slot_sat[0], 32'd1234, "slot 0 saturation total");
  read_expect(ERR_STATUS, 32'h400);
  write_ok(ERR_STATUS, '1);

  // Error events of two units for one slot in one cycle
  flags_a = '0;
  flags_a.chirp_short = 1'b1;
  flags_b = '0;
  flags_b.range_overflow = 1'b1;
  flags_b.axi_error = 1'b1;
  next_cycle();
  err_valid    = 3'b011;
  err_slot     = 3'b000;
  err_flags[0] = flags_a;
  err_flags[1] = flags_b;
  next_cycle();
  err_valid = '0;
  sample();
  check_eq(slot_err[0], flags_a | flags_b, "slot 0 error flags");
  check_eq(slot_err[1], '0, "slot 1 error flags");
  read_expect(ERR_STATUS, 32'(flags_a | flags_b));
  read_expect(IRQ_STATUS, 32'h4);
  write_ok(IRQ_STATUS, '1);

  // Frame 0 to the back end, frame 1 in slot 1 with the other profile
  pulse_front_done(1'b0);
  expect_slot_states(SLOT_BACK, SLOT_FREE, "frame 0 written");
  check(dop_frame_valid && !dop_frame_slot, "Doppler offer of frame 0");
  write_staging(second);
  write_ok(CTRL, CTRL_ENABLE | CTRL_COMMIT);
  pulse_start(granted, slot, number, prof);
  check(granted && slot && number == 1, "frame 1 granted in slot 1");
  expected_ctx = '{prof: profile_of(second), frame: 16'd1, cube_base: regions.cube_base[1],
                   power_base: regions.power_base[1]};
  sample();
  check_eq(ctx[1], expected_ctx, "slot 1 context");
  check_eq(ctx[0].prof, profile_of(first), "slot 0 context kept");
  pulse_front_done(1'b1);
  expect_slot_states(SLOT_BACK, SLOT_BACK, "both frames written");

  // Doppler engine takes the older frame first, and the offer holds
  repeat (5) begin
    sample();
    check(dop_frame_valid && !dop_frame_slot, "older frame offered first");
    next_cycle();
  end
  take_doppler(1'b0);
  sample();
  check(dop_frame_valid && dop_frame_slot, "frame 1 offered after frame 0 was taken");
  take_doppler(1'b1);
  sample();
  check(!dop_frame_valid, "no offer after both were taken");

  // Frame 0 completes: Doppler, then snapshot, then header
  pulse_wm(1'b0, n_first - 1);
  sample();
  check_eq(wm[0], n_first - 1, "slot 0 watermark");
  check(!dop_done[0], "Doppler-complete below N");
  pulse_wm(1'b0, n_first);
  sample();
  check(dop_done[0], "Doppler-complete at N");
  pulse_snap_done(1'b0);
  expect_slot_states(SLOT_BACK, SLOT_BACK, "frame 0 without header");
  pulse_hdr_done(1'b0);
  expect_slot_states(SLOT_FREE, SLOT_BACK, "frame 0 done");
  read_expect(FRAMES_DONE, 32'd1);
  read_expect(LAST_DONE, 32'd0);
  read_expect(IRQ_STATUS, 32'h1);
  check_eq(irq, 1'b1, "irq on FRAME_DONE");
  write_ok(IRQ_STATUS, 32'h1);
  check_eq(irq, 1'b0, "irq after clearing FRAME_DONE");

  // Frame 1 completes with the snapshot last
  pulse_wm(1'b1, n_second);
  pulse_hdr_done(1'b1);
  expect_slot_states(SLOT_FREE, SLOT_BACK, "frame 1 waiting for its snapshot");
  pulse_snap_done(1'b1);
  expect_slot_states(SLOT_FREE, SLOT_FREE, "frame 1 done");
  read_expect(FRAMES_DONE, 32'd2);
  read_expect(LAST_DONE, 32'd1);
  read_expect(STATUS, 32'h01);

  // Back-end order follows frame age, not slot index
  pulse_start(granted, slot, number, prof);
  check(granted && !slot && number == 2, "frame 2 in slot 0");
  pulse_start(granted, slot, number, prof);
  check(granted && slot && number == 3, "frame 3 in slot 1");
  pulse_front_done(1'b0);
  take_doppler(1'b0);
  pulse_wm(1'b0, n_second);
  pulse_snap_done(1'b0);
  pulse_hdr_done(1'b0);
  expect_slot_states(SLOT_FREE, SLOT_FRONT, "frame 2 done");
  pulse_start(granted, slot, number, prof);
  check(granted && !slot && number == 4, "frame 4 in slot 0");
  pulse_front_done(1'b0);
  sample();
  check(!dop_frame_valid, "frame 4 not offered before the older frame 3");
  pulse_front_done(1'b1);
  take_doppler(1'b1);
  take_doppler(1'b0);

  // Abort of frame 5 while frames 3 and 4 are in the back end
  pulse_wm(1'b1, n_second);
  pulse_snap_done(1'b1);
  pulse_hdr_done(1'b1);
  expect_slot_states(SLOT_BACK, SLOT_FREE, "frame 3 done");
  write_ok(IRQ_STATUS, '1);
  write_ok(ERR_STATUS, '1);
  pulse_start(granted, slot, number, prof);
  check(granted && slot && number == 5, "frame 5 in slot 1");
  pulse_abort(1'b1);
  read_expect(FRAMES_ABORTED, 32'd1);
  read_expect(ERR_STATUS, 32'(1) << ERR_ABORT_EARLY_START);
  read_expect(IRQ_STATUS, 32'h6);
  expect_slot_states(SLOT_BACK, SLOT_FRONT, "frame 5 draining");
  pulse_wm(1'b0, n_second);
  pulse_snap_done(1'b0);
  pulse_hdr_done(1'b0);
  expect_slot_states(SLOT_FREE, SLOT_FRONT, "frame 4 done while frame 5 drains");

  // Request and abort in one cycle: the new frame takes the free slot
  pulse_abort_done(1'b1);
  expect_slot_states(SLOT_FREE, SLOT_FREE, "frame 5 drained");
  pulse_start(granted, slot, number, prof);
  check(granted && !slot && number == 6, "frame 6 in slot 0");
  next_cycle();
  frame_beat = 1'b1;
  next_cycle();
  frame_beat = 1'b0;
  repeat (FRAME_REQ_LATENCY - 1) next_cycle();
  frame_abort      = 1'b1;
  frame_abort_slot = 1'b0;
  sample();
  check(frame_grant && frame_slot && frame_num == 7, "frame 7 granted while frame 6 aborts");
  next_cycle();
  frame_abort = 1'b0;
  expect_slot_states(SLOT_FRONT, SLOT_FRONT, "frame 6 draining, frame 7 front");
  pulse_front_done(1'b1);
  sample();
  check(dop_frame_valid && dop_frame_slot, "aborted older frame is skipped");
  pulse_abort_done(1'b0);
  take_doppler(1'b1);
  read_expect(FRAMES_ABORTED, 32'd2);
  read_expect(LAST_DONE, 32'd4);
  read_expect(FRAMES_DONE, 32'd5);

  // Slot state is cleared for the next frame in the slot
  pulse_start(granted, slot, number, prof);
  check(granted && !slot && number == 8, "frame 8 in slot 0");
  sample();
  check_eq({slot_err[0], slot_sat[0], wm[0], dop_done[0]}, '0, "slot 0 cleared at grant");
endtask

// TABLES
task automatic table_write(int table_id, bit bank, int index, logic [31:0] data);
  write_ok(TABLE_BASE[table_id][bank] + 16'(4 * index), data);
endtask

function automatic logic [31:0] table_value(int table_id, bit bank, int index);
  return {16'(index * 40503 + table_id * 7919), 16'(index * 2654 + bank * 977 + table_id)};
endfunction

task automatic unit_read(int table_id, bit bank, int index, output logic [31:0] data);
  next_cycle();
  unique case (table_id)
    0: begin
      rwin_rd_en = 1'b1;
      rwin_bank  = bank;
      rwin_addr  = RANGE_W'(index);
    end
    1: begin
      dwin_rd_en = 1'b1;
      dwin_bank  = bank;
      dwin_addr  = LOOP_W'(index);
    end
    2: begin
      cal_rd_en = 1'b1;
      cal_bank  = bank;
      cal_addr  = VCH_W'(index);
    end
    default: begin
      map_rd_en = 1'b1;
      map_bank  = bank;
      map_addr  = VCH_W'(index);
    end
  endcase
  next_cycle();
  {rwin_rd_en, dwin_rd_en, cal_rd_en, map_rd_en} = '0;
  sample();
  unique case (table_id)
    0:       data = 32'(rwin_data);
    1:       data = 32'(dwin_data);
    2:       data = cal_data;
    default: data = 32'(map_data);
  endcase
endtask

task automatic test_tables();
  regions_t       regions;
  profile_words_t words;
  bit             granted;
  bit             slot;
  logic [15:0]    number;
  profile_t       prof;
  logic [31:0]    data;
  int unsigned    step;

  regions = make_regions();
  words   = make_profile(8, 6, 4'b0101, 1);
  reset_dut();

  // Write and read back every entry of every bank
  for (int t = 0; t < 4; t++) begin
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < TABLE_LENGTH[t]; i++) begin
        table_write(t, b[0], i, table_value(t, b[0], i));
        check_eq(apb_waits, 0, "table write wait states");
      end
    end
  end
  for (int t = 0; t < 4; t++) begin
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < TABLE_LENGTH[t]; i++) begin
        read_expect(TABLE_BASE[t][b] + 16'(4 * i), table_value(t, b[0], i) & TABLE_MASK[t]);
        check_eq(apb_waits, 1, "table read wait states");
      end
    end
  end

  // Entries past the table length
  for (int t = 0; t < 4; t++) begin
    if (TABLE_LENGTH[t] < 256 * (t == 0 ? 4 : 1)) begin
      for (int b = 0; b < 2; b++) begin
        read_refused(TABLE_BASE[t][b] + 16'(4 * TABLE_LENGTH[t]));
        write_refused(TABLE_BASE[t][b] + 16'(4 * TABLE_LENGTH[t]), '1);
      end
    end
  end
  write_refused(TABLE_BASE[2][0] + 16'h8, 32'h1, 4'h3);
  read_expect(TABLE_BASE[2][0] + 16'h8, table_value(2, 1'b0, 2));

  // A frame locks the banks its profile selects: range window 1, Doppler
  // window 0, calibration 1, channel map 0
  configure(words, regions);
  pulse_start(granted, slot, number, prof);
  check(granted && !slot, "frame granted");
  for (int t = 0; t < 4; t++) begin
    bit locked_bank;
    locked_bank = words[8][t];
    read_refused(TABLE_BASE[t][locked_bank] + 16'h4);
    write_refused(TABLE_BASE[t][locked_bank] + 16'h4, 32'h0);
    read_expect(TABLE_BASE[t][!locked_bank] + 16'h4, table_value(t, !locked_bank, 1) & TABLE_MASK[t]);
    table_write(t, !locked_bank, 3, 32'h0000_1111 * (t + 1));
    step = TABLE_LENGTH[t] / 7;
    for (int i = 0; i < TABLE_LENGTH[t]; i += step) begin
      unit_read(t, locked_bank, i, data);
      check_eq(data, table_value(t, locked_bank, i) & TABLE_MASK[t],
               $sformatf("unit read of table %0d entry %0d", t, i));
    end
    unit_read(t, locked_bank, 1, data);
    check_eq(data, table_value(t, locked_bank, 1) & TABLE_MASK[t], "locked entry unchanged");
  end

  // Unit read data is valid one cycle after the enable and then held
  next_cycle();
  rwin_rd_en = 1'b1;
  rwin_bank  = 1'b1;
  rwin_addr  = RANGE_W'(5);
  next_cycle();
  rwin_rd_en = 1'b0;
  rwin_addr  = RANGE_W'(9);
  sample();
  check_eq(rwin_data, 16'(table_value(0, 1'b1, 5)), "range window read latency");
  repeat (3) next_cycle();
  sample();
  check_eq(rwin_data, 16'(table_value(0, 1'b1, 5)), "range window data held");

  // The same bank in both slots stays locked until both are free
  pulse_start(granted, slot, number, prof);
  check(granted && slot, "second frame granted");
  drain_slot(1'b0);
  read_refused(TABLE_BASE[0][1] + 16'h4);
  drain_slot(1'b1);
  read_expect(TABLE_BASE[0][1] + 16'h4, table_value(0, 1'b1, 1) & TABLE_MASK[0]);

  // A table write completing in the cycle of the grant that locks its bank
  fork
    apb(1'b1, TABLE_BASE[2][1] + 16'h10, 32'hCAFE_F00D);
    begin
      bit          race_granted;
      bit          race_slot;
      logic [15:0] race_number;
      profile_t    race_prof;
      next_cycle();
      pulse_start(race_granted, race_slot, race_number, race_prof);
      check(race_granted, "grant racing a table write");
    end
  join
  check(!apb_err, "table write in the grant cycle refused");
  unit_read(2, 1'b1, 4, data);
  check_eq(data, 32'hCAFE_F00D, "table write in the grant cycle");
  read_refused(TABLE_BASE[2][1] + 16'h10);
endtask
