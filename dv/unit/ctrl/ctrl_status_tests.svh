// REGISTER TABLE
// Reset value, access type and refusal of every register, from the
// generated register table.
function automatic bit in_table(logic [15:0] addr);
  for (int e = 0; e < REG_ENTRIES; e++) begin
    for (int i = 0; i < REG_COUNT[e]; i++) begin
      if (addr == REG_OFFSET[e] + 16'(i) * REG_STRIDE[e]) begin
        return 1'b1;
      end
    end
  end
  return 1'b0;
endfunction

task automatic test_regmap();
  logic [31:0] value;
  logic [15:0] addr;
  string       what;
  int unsigned mapped;

  reset_dut();

  // Reset values with every unit input at rest
  for (int e = 0; e < REG_ENTRIES; e++) begin
    for (int i = 0; i < REG_COUNT[e]; i++) begin
      addr = REG_OFFSET[e] + 16'(i) * REG_STRIDE[e];
      read_expect(addr, REG_RESET[e]);
    end
  end

  // Every word below the tables that is not in the map is refused
  mapped = 0;
  for (int a = 0; a < 16'h400; a += 4) begin
    if (in_table(16'(a))) begin
      mapped++;
    end else begin
      read_refused(16'(a));
      write_refused(16'(a), '1);
    end
  end
  $display("%0d mapped registers below 0x400", mapped);

  // Access types, halted and idle so that region registers accept writes
  for (int e = 0; e < REG_ENTRIES; e++) begin
    for (int i = 0; i < REG_COUNT[e]; i++) begin
      addr = REG_OFFSET[e] + 16'(i) * REG_STRIDE[e];
      what = $sformatf("%s[%0d] at 0x%03h", reg_name(e), i, addr);
      read_value(addr, value);
      unique case (REG_ACCESS[e])
        ACCESS_RO: begin
          write_refused(addr, ~value);
          read_expect(addr, value);
        end
        ACCESS_W1C: begin
          write_ok(addr, '1);
          read_expect(addr, '0);
        end
        default: begin
          write_ok(addr, '1);
          read_expect(addr, REG_MASK[e]);
          write_refused(addr, '0, 4'h7);
          read_expect(addr, REG_MASK[e]);
          write_ok(addr, '0);
          read_expect(addr, '0);
          write_ok(addr, 32'hA5C3_5A3C);
          read_expect(addr, 32'hA5C3_5A3C & REG_MASK[e]);
          write_ok(addr, value);
          // CTRL.ENABLE left at 1 would refuse the region registers below
          if (addr == CTRL) begin
            write_ok(CTRL, 32'h0);
          end
        end
      endcase
      check(!apb_err, what);
    end
  end

  // Idle-only registers refuse writes while enabled or busy
  for (int busy = 0; busy < 3; busy++) begin
    write_ok(CTRL, (busy == 0) ? CTRL_ENABLE : 32'h0);
    ingress_busy = busy == 1;
    mem_idle     = busy != 2;
    for (int e = 0; e < REG_ENTRIES; e++) begin
      if (REG_ACCESS[e] == ACCESS_IDLE) begin
        read_value(REG_OFFSET[e], value);
        write_refused(REG_OFFSET[e], ~value);
        read_expect(REG_OFFSET[e], value);
      end
    end
  end
  ingress_busy = 1'b0;
  mem_idle     = 1'b1;
  write_ok(CTRL, 32'h0);
endtask

// ERROR STATUS AND INTERRUPT
// chirp_short, chirp_long, slot_error, excess_chirps, adc_saturation
localparam int STREAM_FLAGS[5] = '{0, 1, 2, 8, 10};
localparam int FRAME_FLAGS = 12;

typedef enum int {
  SOURCE_UNIT,
  SOURCE_AXI,
  SOURCE_ECC_CORRECTED,
  SOURCE_ECC_DOUBLE,
  SOURCE_LIST,
  SOURCE_SATURATION,
  SOURCE_DISABLED,
  SOURCE_NO_SLOT,
  SOURCE_INVALID,
  SOURCE_ABORT
} err_source_e;

typedef struct {
  err_source_e source;
  int          detail;  // unit and flag bit of a unit event, memory of an ECC event, abort reasons
  int          err_bit;
  string       name;
} err_case_t;

// Drives one error event. Refusals and aborts need a configured block, which
// the caller has set up: enabled with a valid profile, both slots free.
task automatic fire_error(err_case_t item);
  bit          granted;
  bit          slot;
  logic [15:0] number;
  profile_t    prof;

  unique case (item.source)
    SOURCE_UNIT: begin
      next_cycle();
      err_valid[item.detail / 16]           = 1'b1;
      err_slot[item.detail / 16]            = 1'(item.detail);
      err_flags[item.detail / 16]           = '0;
      err_flags[item.detail / 16][item.detail % 16] = 1'b1;
      next_cycle();
      err_valid = '0;
      err_flags = '0;
    end
    SOURCE_AXI: begin
      next_cycle();
      mem_err_valid = 1'b1;
      next_cycle();
      mem_err_valid = 1'b0;
    end
    SOURCE_ECC_CORRECTED, SOURCE_ECC_DOUBLE: begin
      next_cycle();
      if (item.source == SOURCE_ECC_CORRECTED) begin
        ecc_event[item.detail].corrected = ECC_COUNT_W'(1);
      end else begin
        ecc_event[item.detail].uncorrectable = ECC_COUNT_W'(1);
      end
      next_cycle();
      ecc_event = '0;
      next_cycle();
    end
    SOURCE_LIST: begin
      next_cycle();
      list_overflow = 1'b1;
      next_cycle();
      list_overflow = 1'b0;
    end
    SOURCE_SATURATION: begin
      next_cycle();
      frame_end      = 1'b1;
      frame_end_slot = 1'b0;
      frame_end_sat  = 32'd7;
      next_cycle();
      frame_end     = 1'b0;
      frame_end_sat = '0;
    end
    SOURCE_DISABLED: begin
      write_ok(CTRL, 32'h0);
      pulse_start(granted, slot, number, prof);
      check(!granted, {item.name, ": granted while disabled"});
      write_ok(CTRL, CTRL_ENABLE);
    end
    SOURCE_NO_SLOT: begin
      pulse_start(granted, slot, number, prof);
      pulse_start(granted, slot, number, prof);
      pulse_start(granted, slot, number, prof);
      check(!granted, {item.name, ": granted without a free slot"});
      drain_slot(1'b0);
      drain_slot(1'b1);
    end
    SOURCE_INVALID: begin
      write_ok(STAGING, 32'h86);
      write_ok(CTRL, CTRL_ENABLE | CTRL_COMMIT);
      pulse_start(granted, slot, number, prof);
      check(!granted, {item.name, ": granted with an invalid profile"});
      write_ok(STAGING, 32'h57);
      write_ok(CTRL, CTRL_ENABLE | CTRL_COMMIT);
    end
    default: begin
      abort_reason_t reason;
      err_flags_t    flags;
      reason = abort_reason_t'(item.detail[1:0]);
      flags  = '0;
      if (item.detail >= 16) begin
        flags[item.detail/16-1] = 1'b1;
      end
      pulse_start(granted, slot, number, prof);
      check(granted, {item.name, ": not granted"});
      drain_slot(slot, reason, flags);
    end
  endcase
endtask

task automatic test_errors();
  err_case_t   cases[$];
  logic [31:0] status;
  logic [31:0] other;
  logic [31:0] expected;
  regions_t    regions;

  for (int u = 0; u < NUM_ERR_SOURCES; u++) begin
    for (int b = 0; b < FRAME_FLAGS; b++) begin
      cases.push_back('{SOURCE_UNIT, 16 * u + b, b, $sformatf("unit %0d flag %0d", u, b)});
    end
  end
  cases.push_back('{SOURCE_AXI, 0, 6, "error response"});
  for (int m = 0; m < NUM_ECC_MEMS; m++) begin
    cases.push_back('{SOURCE_ECC_CORRECTED, m, 20, $sformatf("corrected read of memory %0d", m)});
    cases.push_back('{SOURCE_ECC_DOUBLE, m, 7, $sformatf("double error of memory %0d", m)});
  end
  cases.push_back('{SOURCE_LIST, 0, 9, "list overflow"});
  cases.push_back('{SOURCE_SATURATION, 0, 10, "saturation total"});
  cases.push_back('{SOURCE_DISABLED, 0, 18, "refused while disabled"});
  cases.push_back('{SOURCE_NO_SLOT, 0, 17, "refused without a free slot"});
  cases.push_back('{SOURCE_INVALID, 0, 16, "refused for an invalid profile"});
  cases.push_back('{SOURCE_ABORT, 1, 19, "abort for an early frame start"});
  cases.push_back('{SOURCE_ABORT, 2, 21, "abort for a chirp buffer overflow"});
  foreach (STREAM_FLAGS[k]) begin
    cases.push_back('{SOURCE_ABORT, 16 * (STREAM_FLAGS[k] + 1) + 1, STREAM_FLAGS[k],
                      $sformatf("stream flag %0d of an aborted frame", STREAM_FLAGS[k])});
  end

  regions = make_regions();
  reset_dut();
  read_expect(ERR_ENABLE, 32'h003F_0FFF);
  configure(make_profile(7, 5), regions);
  write_ok(IRQ_ENABLE, 32'h4);

  foreach (cases[i]) begin
    err_case_t item;
    item     = cases[i];
    expected = 32'(1) << item.err_bit;

    // Enabled: the bit rises and sets ERROR, which drives irq_o
    write_ok(ERR_STATUS, '1);
    write_ok(IRQ_STATUS, '1);
    write_ok(ERR_ENABLE, expected);
    check_eq(irq, 1'b0, {item.name, ": irq before the event"});
    fire_error(item);
    read_value(ERR_STATUS, status);
    check_eq(status & ~(32'(1) << ERR_ABORT_EARLY_START),
             expected & ~(32'(1) << ERR_ABORT_EARLY_START),
             {item.name, ": ERR_STATUS"});
    read_value(IRQ_STATUS, other);
    check_eq(other[IRQ_ERROR], 1'b1, {item.name, ": ERROR with the bit enabled"});
    check_eq(irq, 1'b1, {item.name, ": irq with the bit enabled"});

    // The same event again while the bit is set raises nothing
    write_ok(IRQ_STATUS, 32'h4);
    fire_error(item);
    read_value(IRQ_STATUS, other);
    check_eq(other[IRQ_ERROR], 1'b0, {item.name, ": ERROR from a bit already set"});

    // Enabling a bit that is already set raises nothing either
    write_ok(ERR_ENABLE, '0);
    write_ok(ERR_ENABLE, expected);
    read_value(IRQ_STATUS, other);
    check_eq(other[IRQ_ERROR], 1'b0, {item.name, ": ERROR from an enable write"});

    // Disabled: the bit is recorded, ERROR stays 0. Aborts are masked too,
    // because a refusal case drains its slots by aborting them.
    write_ok(ERR_STATUS, '1);
    write_ok(IRQ_STATUS, '1);
    write_ok(ERR_ENABLE, ~(expected | (32'(1) << ERR_ABORT_EARLY_START)));
    fire_error(item);
    read_value(ERR_STATUS, status);
    check_eq(status & expected, expected, {item.name, ": ERR_STATUS with the bit masked"});
    read_value(IRQ_STATUS, other);
    check_eq(other[IRQ_ERROR], 1'b0, {item.name, ": ERROR with the bit masked"});
    check_eq(irq, 1'b0, {item.name, ": irq with the bit masked"});

    // ERROR is gated by IRQ_ENABLE as well
    write_ok(ERR_STATUS, '1);
    write_ok(ERR_ENABLE, expected);
    write_ok(IRQ_ENABLE, 32'h0);
    fire_error(item);
    read_value(IRQ_STATUS, other);
    check_eq(other[IRQ_ERROR], 1'b1, {item.name, ": ERROR with irq disabled"});
    check_eq(irq, 1'b0, {item.name, ": irq with ERROR disabled"});
    write_ok(IRQ_ENABLE, 32'h4);
    check_eq(irq, 1'b1, {item.name, ": irq after enabling ERROR"});
  end

  // A clear and a new event on one bit in one cycle leave it set and raise ERROR
  write_ok(ERR_STATUS, '1);
  write_ok(IRQ_STATUS, '1);
  write_ok(ERR_ENABLE, 32'h40);
  fire_error(cases[NUM_ERR_SOURCES * FRAME_FLAGS]);
  write_ok(IRQ_STATUS, '1);
  fork
    write_ok(ERR_STATUS, 32'h40);
    begin
      // The access cycle of the write is the second cycle of the transfer
      repeat (2) next_cycle();
      mem_err_valid = 1'b1;
      next_cycle();
      mem_err_valid = 1'b0;
    end
  join
  read_expect(ERR_STATUS, 32'h40);
  read_expect(IRQ_STATUS, 32'h4);
  write_ok(ERR_ENABLE, 32'h003F_0FFF);

  // One abort with both reasons sets both bits and counts once
  write_ok(ERR_STATUS, '1);
  write_ok(IRQ_STATUS, '1);
  read_value(FRAMES_ABORTED, other);
  begin
    bit          granted;
    bit          slot;
    logic [15:0] number;
    profile_t    prof;
    pulse_start(granted, slot, number, prof);
    check(granted, "both reasons: not granted");
    drain_slot(slot, '{overflow: 1'b1, early_start: 1'b1}, err_flags_t'(11'h507));
  end
  read_expect(ERR_STATUS, (32'(1) << ERR_ABORT_EARLY_START) | (32'(1) << ERR_ABORT_OVERFLOW)
              | 32'h507);
  read_expect(FRAMES_ABORTED, other + 1);
  read_expect(IRQ_STATUS, (32'(1) << IRQ_FRAME_DROPPED) | (32'(1) << IRQ_ERROR));

  // Abort flags without an abort set nothing
  write_ok(ERR_STATUS, '1);
  next_cycle();
  frame_abort_reason = '{overflow: 1'b1, early_start: 1'b1};
  frame_abort_flags  = err_flags_t'(11'h507);
  next_cycle();
  frame_abort_reason = '0;
  frame_abort_flags  = '0;
  read_expect(ERR_STATUS, '0);
  write_ok(IRQ_STATUS, '1);
endtask

// STATUS-ONLY FRAME ERRORS
// An event marked status-only sets its ERR_STATUS bit and leaves the flags of
// the frame in its slot alone, while an unmarked one sets both.
task automatic unit_event(int unit, bit slot, err_flags_t flags, bit status_only);
  next_cycle();
  err_valid[unit]       = 1'b1;
  err_slot[unit]        = slot;
  err_flags[unit]       = flags;
  err_status_only[unit] = status_only;
  next_cycle();
  err_valid       = '0;
  err_flags       = '0;
  err_status_only = '0;
endtask

task automatic test_status_only();
  bit          granted;
  bit          slot;
  logic [15:0] number;
  profile_t    prof;
  err_flags_t  long_flag;
  err_flags_t  excess_flag;
  err_flags_t  slot_flag;

  long_flag   = '0;
  long_flag.chirp_long = 1'b1;
  excess_flag = '0;
  excess_flag.excess_chirps = 1'b1;
  slot_flag   = '0;
  slot_flag.slot_error = 1'b1;

  reset_dut();
  configure(make_profile(7, 5), make_regions());
  pulse_start(granted, slot, number, prof);
  check(granted, "status-only: frame not granted");

  for (int u = 0; u < NUM_ERR_SOURCES; u++) begin
    string what;
    what = $sformatf("unit %0d", u);
    write_ok(ERR_STATUS, '1);
    unit_event(u, slot, long_flag, 1'b1);
    sample();
    check_eq(slot_err[slot], '0, {what, ": slot flags after a status-only event"});
    read_expect(ERR_STATUS, 32'(long_flag));

    unit_event(u, slot, excess_flag, 1'b0);
    sample();
    check_eq(slot_err[slot], excess_flag, {what, ": slot flags after a normal event"});
    read_expect(ERR_STATUS, 32'(long_flag | excess_flag));
    drain_slot(slot);
    pulse_start(granted, slot, number, prof);
    check(granted, {what, ": next frame not granted"});
    check_eq(slot_err[slot], '0, {what, ": slot flags of the next frame"});
  end

  // Ingress status-only and cube writer normal in one cycle, into one slot
  write_ok(ERR_STATUS, '1);
  next_cycle();
  err_valid          = 4'b1001;
  err_slot           = {4{slot}};
  err_flags[3]       = long_flag | excess_flag;
  err_flags[0]       = slot_flag;
  err_status_only[3] = 1'b1;
  next_cycle();
  err_valid       = '0;
  err_flags       = '0;
  err_status_only = '0;
  sample();
  check_eq(slot_err[slot], slot_flag, "slot flags after a mixed cycle");
  read_expect(ERR_STATUS, 32'(long_flag | excess_flag | slot_flag));
  check_eq(slot_err[!slot], '0, "flags of the other slot");
  drain_slot(slot);
endtask

// ECC REGISTERS
function automatic logic [15:0] ecc_reg(int m, int word);
  return 16'h0A0 + 16'(16 * m + 4 * word);
endfunction

task automatic ecc_pulse(int m, int corrected, int uncorrectable, logic [19:0] addr);
  next_cycle();
  ecc_event[m].corrected     = ECC_COUNT_W'(corrected);
  ecc_event[m].uncorrectable = ECC_COUNT_W'(uncorrectable);
  ecc_event[m].addr          = addr;
  next_cycle();
  ecc_event[m] = '0;
endtask

function automatic logic [31:0] inject_word(int m, int bit_a, int bit_b, bit two, bit continuous,
                                            bit arm);
  return (32'(m) << 20) | (32'(arm) << 18) | (32'(continuous) << 17) | (32'(two) << 16)
       | (32'(bit_b) << 8) | 32'(bit_a);
endfunction

task automatic expect_inject(int armed_mem, logic [31:0] word, string what);
  sample();
  for (int m = 0; m < NUM_ECC_MEMS; m++) begin
    ecc_inject_t expected;
    expected = '0;
    if (m == armed_mem) begin
      expected.armed      = 1'b1;
      expected.continuous = word[17];
      expected.two_bits   = word[16];
      expected.bit_b      = word[15:8];
      expected.bit_a      = word[7:0];
    end
    check_eq(ecc_inject[m], expected, $sformatf("%s: ecc_inject[%0d]", what, m));
  end
endtask

task automatic test_ecc();
  logic [31:0] word;

  reset_dut();

  // Counts and first address per memory
  for (int m = 0; m < NUM_ECC_MEMS; m++) begin
    ecc_pulse(m, 3, 0, '0);
    ecc_pulse(m, 7, 0, '0);
    ecc_pulse(m, 0, 2, 20'h1_2340 + 20'(m));
    ecc_pulse(m, 1, 1, 20'hF_0000);
  end
  for (int m = 0; m < NUM_ECC_MEMS; m++) begin
    read_expect(ecc_reg(m, 0), 32'd11);
    read_expect(ecc_reg(m, 1), 32'd3);
    read_expect(ecc_reg(m, 2), 32'h8001_2340 + 32'(m));
  end
  read_expect(ERR_STATUS, 32'h0010_0080);

  // Clear of one memory leaves the others
  write_ok(ECC_CLEAR, 32'h2);
  read_expect(ECC_CLEAR, '0);
  for (int m = 0; m < NUM_ECC_MEMS; m++) begin
    read_expect(ecc_reg(m, 0), (m == 1) ? '0 : 32'd11);
    read_expect(ecc_reg(m, 1), (m == 1) ? '0 : 32'd3);
    read_expect(ecc_reg(m, 2), (m == 1) ? '0 : 32'h8001_2340 + 32'(m));
  end
  ecc_pulse(1, 0, 1, 20'h0_0077);
  read_expect(ecc_reg(1, 2), 32'h8000_0077);

  // An event that reaches the counts in the cycle of the clear counts after it
  fork
    write_ok(ECC_CLEAR, 32'h1);
    begin
      // The event is registered once, so it is driven one cycle before the access cycle
      next_cycle();
      ecc_event[0].corrected     = ECC_COUNT_W'(2);
      ecc_event[0].uncorrectable = ECC_COUNT_W'(1);
      ecc_event[0].addr          = 20'h0_0ABC;
      next_cycle();
      ecc_event[0] = '0;
    end
  join
  read_expect(ecc_reg(0, 0), 32'd2);
  read_expect(ecc_reg(0, 1), 32'd1);
  read_expect(ecc_reg(0, 2), 32'h8000_0ABC);
  write_ok(ECC_CLEAR, 32'h7);
  for (int m = 0; m < NUM_ECC_MEMS; m++) begin
    for (int k = 0; k < 3; k++) begin
      read_expect(ecc_reg(m, k), '0);
    end
  end

  // Counts stick at 2^32 - 1. The counters are preset near the top by a
  // hierarchical deposit, because 2^32 events would take hours.
  for (int m = 0; m < NUM_ECC_MEMS; m++) begin
    next_cycle();
    u_dut.u_ecc.corrected_q[m]   = 32'hFFFF_FFFB;
    u_dut.u_ecc.uncorrected_q[m] = 32'hFFFF_FFFD;
    read_expect(ecc_reg(m, 0), 32'hFFFF_FFFB);
    read_expect(ecc_reg(m, 1), 32'hFFFF_FFFD);
    ecc_pulse(m, 3, 1, 20'h0_0011);
    read_expect(ecc_reg(m, 0), 32'hFFFF_FFFE);
    read_expect(ecc_reg(m, 1), 32'hFFFF_FFFE);
    ecc_pulse(m, 7, 7, 20'h0_0022);
    read_expect(ecc_reg(m, 0), 32'hFFFF_FFFF);
    read_expect(ecc_reg(m, 1), 32'hFFFF_FFFF);
    ecc_pulse(m, 1, 1, 20'h0_0033);
    ecc_pulse(m, 7, 7, 20'h0_0044);
    read_expect(ecc_reg(m, 0), 32'hFFFF_FFFF);
    read_expect(ecc_reg(m, 1), 32'hFFFF_FFFF);
    read_expect(ecc_reg(m, 2), 32'h8000_0011);
  end
  write_ok(ECC_CLEAR, 32'h7);
  for (int m = 0; m < NUM_ECC_MEMS; m++) begin
    for (int k = 0; k < 3; k++) begin
      read_expect(ecc_reg(m, k), '0);
    end
  end

  // Single-shot injection: armed until the memory reports it
  expect_inject(-1, '0, "after reset");
  for (int m = 0; m < NUM_ECC_MEMS; m++) begin
    word = inject_word(m, 5 + m, 40 + m, m == 2, 1'b0, 1'b1);
    write_ok(ECC_INJECT, word);
    read_expect(ECC_INJECT, word);
    expect_inject(m, word, $sformatf("armed for memory %0d", m));

    // A report from another memory is ignored
    next_cycle();
    ecc_event[(m + 1) % NUM_ECC_MEMS].injected = 1'b1;
    next_cycle();
    ecc_event = '0;
    expect_inject(m, word, "after a report of another memory");

    // The report disarms in the next cycle
    next_cycle();
    ecc_event[m].injected = 1'b1;
    sample();
    check_eq(ecc_inject[m].armed, 1'b1, "armed in the cycle of the injection");
    next_cycle();
    ecc_event = '0;
    expect_inject(-1, '0, "after the injection");
    read_expect(ECC_INJECT, word & ~(32'(1) << 18));
  end

  // Continuous injection stays armed until software disarms it
  word = inject_word(2, 200, 3, 1'b1, 1'b1, 1'b1);
  write_ok(ECC_INJECT, word);
  repeat (3) begin
    next_cycle();
    ecc_event[2].injected = 1'b1;
  end
  next_cycle();
  ecc_event = '0;
  expect_inject(2, word, "continuous after three injections");
  write_ok(ECC_INJECT, word & ~(32'(1) << 18));
  expect_inject(-1, '0, "continuous disarmed");

  // A write in the cycle of the injection wins
  write_ok(ECC_INJECT, inject_word(0, 1, 0, 1'b0, 1'b0, 1'b1));
  word = inject_word(0, 9, 10, 1'b1, 1'b0, 1'b1);
  fork
    write_ok(ECC_INJECT, word);
    begin
      repeat (2) next_cycle();
      ecc_event[0].injected = 1'b1;
      next_cycle();
      ecc_event = '0;
    end
  join
  expect_inject(0, word, "write in the cycle of the injection");
  read_expect(ECC_INJECT, word);

  // Memory 3 arms nothing
  write_ok(ECC_INJECT, inject_word(3, 1, 2, 1'b1, 1'b0, 1'b1));
  expect_inject(-1, '0, "memory 3");
  write_ok(ECC_INJECT, '0);
endtask

// MEMORY PORT COUNTERS AND REPAIR COUNTS
task automatic set_live(logic [31:0] seed);
  for (int c = 0; c < NUM_STATS; c++) begin
    mem_stat_beats[c]  = seed + 32'(c * 3);
    mem_stat_bursts[c] = (seed >> 3) + 32'(c);
    mem_stat_active[c] = seed * 2 + 32'(c * 5);
  end
endtask

// Counts between the live values of two seeds, or since reset
task automatic expect_stats(logic [31:0] now, logic [31:0] zero, string what,
                            bit since_reset = 1'b0);
  logic [31:0] base[3];
  for (int c = 0; c < NUM_STATS; c++) begin
    if (since_reset) begin
      base = '{0, 0, 0};
    end else begin
      base = '{zero + 32'(c * 3), (zero >> 3) + 32'(c), zero * 2 + 32'(c * 5)};
    end
    read_expect(MEM_STATS + 16'(16 * c), (now + 32'(c * 3)) - base[0]);
    read_expect(MEM_STATS + 16'(16 * c + 4), ((now >> 3) + 32'(c)) - base[1]);
    read_expect(MEM_STATS + 16'(16 * c + 8), (now * 2 + 32'(c * 5)) - base[2]);
  end
  check(!apb_err, what);
endtask

task automatic test_counters();
  bit          granted;
  bit          slot;
  logic [15:0] number;
  profile_t    prof;

  reset_dut();

  // Snapshot of the counts since reset, held until the next snapshot
  set_live(32'h0000_1000);
  for (int k = 0; k < 3 * NUM_STATS; k++) begin
    read_expect(MEM_STATS + 16'(16 * (k / 3) + 4 * (k % 3)), '0);
  end
  write_ok(MEM_STAT_CTRL, 32'h1);
  read_expect(MEM_STAT_CTRL, '0);
  set_live(32'h0000_2000);
  expect_stats(32'h0000_1000, '0, "first snapshot held", 1'b1);
  write_ok(MEM_STAT_CTRL, 32'h1);
  expect_stats(32'h0000_2000, '0, "second snapshot", 1'b1);

  // Clear, then a snapshot counts from the clear; the counters wrap
  set_live(32'hFFFF_FF00);
  write_ok(MEM_STAT_CTRL, 32'h2);
  expect_stats(32'h0000_2000, '0, "clear leaves the snapshot", 1'b1);
  set_live(32'h0000_0100);
  write_ok(MEM_STAT_CTRL, 32'h1);
  expect_stats(32'h0000_0100, 32'hFFFF_FF00, "snapshot after a clear, across the wrap");

  // Snapshot and clear together: the snapshot comes first
  set_live(32'h0000_0900);
  write_ok(MEM_STAT_CTRL, 32'h3);
  expect_stats(32'h0000_0900, 32'hFFFF_FF00, "snapshot with clear");
  set_live(32'h0000_0A00);
  write_ok(MEM_STAT_CTRL, 32'h1);
  expect_stats(32'h0000_0A00, 32'h0000_0900, "snapshot after snapshot with clear");

  // The snapshot takes the counters of its access cycle
  fork
    write_ok(MEM_STAT_CTRL, 32'h1);
    begin
      repeat (3) next_cycle();
      set_live(32'h0000_0B00);
    end
  join
  expect_stats(32'h0000_0A00, 32'h0000_0900, "counts after the access cycle left out");
  reset_dut();
  write_ok(MEM_STAT_CTRL, 32'h1);
  expect_stats(32'h0000_0B00, '0, "snapshot after reset", 1'b1);

  // Repair counts of the last frame, and the run count of each slot
  configure(make_profile(7, 5), make_regions());
  pulse_start(granted, slot, number, prof);
  check(granted && !slot, "frame 0 in slot 0");
  pulse_start(granted, slot, number, prof);
  check(granted && slot, "frame 1 in slot 1");
  next_cycle();
  repair_count_valid  = 1'b1;
  repair_count.frame  = 16'd0;
  repair_count.slot   = 1'b0;
  repair_count.runs   = 32'd1234;
  repair_count.zeroed = 32'd56789;
  next_cycle();
  repair_count.frame  = 16'd1;
  repair_count.slot   = 1'b1;
  repair_count.runs   = 32'h0001_0000;
  repair_count.zeroed = 32'hFFFF_FFFF;
  next_cycle();
  repair_count_valid = 1'b0;
  sample();
  check_eq(slot_runs[0], 16'd1234, "run count of slot 0");
  check_eq(slot_runs[1], 16'hFFFF, "run count of slot 1, capped");
  read_expect(REPAIR_BURSTS, 32'h0001_0000);
  read_expect(REPAIR_ZEROED, 32'hFFFF_FFFF);

  // A count of an older frame is not taken by the slot
  next_cycle();
  repair_count_valid = 1'b1;
  repair_count.frame = 16'd7;
  repair_count.slot  = 1'b0;
  repair_count.runs  = 32'd5;
  next_cycle();
  repair_count_valid = 1'b0;
  sample();
  check_eq(slot_runs[0], 16'd1234, "count of another frame");
  read_expect(REPAIR_BURSTS, 32'd5);

  // The next grant of a slot clears its count
  drain_slot(1'b0);
  pulse_start(granted, slot, number, prof);
  check(granted && !slot, "frame 2 in slot 0");
  sample();
  check_eq(slot_runs[0], 16'd0, "run count cleared at grant");
  check_eq(slot_runs[1], 16'hFFFF, "run count of the other slot kept");
  drain_slot(1'b0);
  drain_slot(1'b1);
endtask
