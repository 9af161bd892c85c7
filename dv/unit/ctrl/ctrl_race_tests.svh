// ENABLE AND SLOT RELEASE AGAINST A FRAME REQUEST
// Offsets count from the cycle of the frame-start beat that the request
// stands for. A request is answered with CTRL.ENABLE and the slot states of
// that cycle.
int unsigned race_dropped = 0;

task automatic expect_outcome(bit granted, bit expect_grant, int unsigned reason, string what);
  logic [31:0] status;

  check_eq(granted, expect_grant, {what, ": grant"});
  race_dropped += granted ? 0 : 1;
  read_value(ERR_STATUS, status);
  check_eq(status[reason], !granted, {what, ": refusal reason"});
  read_expect(FRAMES_DROPPED, race_dropped);
  write_ok(ERR_STATUS, '1);
  write_ok(IRQ_STATUS, '1);
endtask

// The offset is the access cycle of the CTRL write less the beat cycle
task automatic enable_race(bit enabled, int offset, bit expect_grant, string what);
  bit          granted;
  bit          slot;
  logic [15:0] number;
  profile_t    prof;
  int unsigned beat_cycle;

  write_ok(CTRL, enabled ? CTRL_ENABLE : 32'h0);
  fork
    begin
      repeat (offset + 2) next_cycle();
      apb(1'b1, CTRL, enabled ? 32'h0 : CTRL_ENABLE);
    end
    begin
      repeat (3) next_cycle();
      beat_cycle = cycle + 1;
      pulse_start(granted, slot, number, prof);
    end
  join
  check(!apb_err, {what, ": CTRL write refused"});
  check_eq(apb_done_cycle - beat_cycle, 32'(offset), {what, ": write placement"});
  if (granted) begin
    check(!slot, {what, ": slot"});
    drain_slot(slot);
  end
  expect_outcome(granted, expect_grant, ERR_DISABLED, what);
endtask

// Both slots drain aborted frames at the beat, and slot 0 reads FREE from
// the beat cycle plus the offset.
task automatic release_race(int offset, bit expect_grant, string what);
  bit          granted;
  bit          slot;
  logic [15:0] number;
  profile_t    prof;
  int unsigned beat_cycle;
  int unsigned free_cycle;

  write_ok(CTRL, CTRL_ENABLE);
  pulse_start(granted, slot, number, prof);
  check(granted && !slot, {what, ": first frame in slot 0"});
  pulse_start(granted, slot, number, prof);
  check(granted && slot, {what, ": second frame in slot 1"});
  pulse_abort(1'b0);
  pulse_abort(1'b1);
  write_ok(ERR_STATUS, '1);
  write_ok(IRQ_STATUS, '1);
  fork
    begin
      repeat (offset + 2) next_cycle();
      pulse_abort_done(1'b0);
      free_cycle = cycle;
    end
    begin
      repeat (3) next_cycle();
      beat_cycle = cycle + 1;
      next_cycle();
      frame_beat = 1'b1;
      sample();
      check(u_dut.slot_state == {SLOT_FRONT, SLOT_FRONT} || offset <= 0,
            {what, ": no slot FREE at the beat"});
      next_cycle();
      frame_beat = 1'b0;
      repeat (FRAME_REQ_LATENCY - 1) next_cycle();
      sample();
      granted = frame_grant;
      slot    = frame_slot;
      next_cycle();
    end
  join
  check_eq(free_cycle - beat_cycle, 32'(offset), {what, ": release placement"});
  if (granted) begin
    check(!slot, {what, ": slot"});
    expect_slot_states(SLOT_FRONT, SLOT_FRONT, {what, ": granted next to the draining slot"});
    drain_slot(1'b0);
  end else begin
    expect_slot_states(SLOT_FREE, SLOT_FRONT, {what, ": released slot stays FREE"});
  end
  pulse_abort_done(1'b1);
  expect_slot_states(SLOT_FREE, SLOT_FREE, {what, ": both drained"});
  expect_outcome(granted, expect_grant, ERR_NO_SLOT, what);
endtask

// Two requests the gap apart, as from one port's frame-start beats. With
// slot 0 held, the first request takes slot 1 and the second finds no slot,
// although slot 1 still read FREE in its beat cycle.
task automatic request_pair(int gap, bit hold, string what);
  bit          granted[2];
  bit          slot[2];
  logic [15:0] number[2];
  profile_t    prof;
  int          k;

  write_ok(CTRL, CTRL_ENABLE);
  if (hold) begin
    pulse_start(granted[0], slot[0], number[0], prof);
    check(granted[0] && !slot[0], {what, ": held frame in slot 0"});
  end
  next_cycle();
  k = 0;
  for (int c = 0; c <= gap + FRAME_REQ_LATENCY; c++) begin
    frame_beat = (c == 0) || (c == gap);
    sample();
    if (frame_start) begin
      granted[k] = frame_grant;
      slot[k]    = frame_slot;
      number[k]  = frame_num;
      k++;
    end
    next_cycle();
  end

  check(granted[0], {what, ": first request granted"});
  check_eq(slot[0], hold, {what, ": first slot"});
  if (!hold) begin
    check(slot[1], {what, ": second slot"});
    check_eq(number[1], number[0] + 1'b1, {what, ": second frame number"});
  end
  expect_slot_states(SLOT_FRONT, SLOT_FRONT, {what, ": both slots taken"});
  drain_slot(1'b0);
  drain_slot(1'b1);
  expect_outcome(granted[1], !hold, ERR_NO_SLOT, what);
endtask

// The offset is the setup cycle of the STATUS read less the beat cycle
task automatic status_race(int offset, logic [31:0] expected, string what);
  bit          granted;
  bit          slot;
  logic [15:0] number;
  profile_t    prof;
  int unsigned beat_cycle;

  fork
    begin
      repeat (offset + 3) next_cycle();
      apb(1'b0, STATUS, '0);
    end
    begin
      repeat (3) next_cycle();
      beat_cycle = cycle + 1;
      pulse_start(granted, slot, number, prof);
    end
  join
  check(granted && !slot, {what, ": grant"});
  check_eq(apb_done_cycle - beat_cycle, 32'(offset + 1), {what, ": read placement"});
  check_eq(apb_rdata, expected, what);
  drain_slot(1'b0);
  write_ok(ERR_STATUS, '1);
  write_ok(IRQ_STATUS, '1);
endtask

// Back-to-back APB writes, driven here because the host model leaves a
// cycle between transfers
task automatic apb_write_pair(logic [15:0] first_addr, logic [31:0] first_data,
                              logic [15:0] second_addr, logic [31:0] second_data,
                              output bit first_err, output bit second_err,
                              output int unsigned first_cycle);
  next_cycle();
  psel    = 1'b1;
  penable = 1'b0;
  pwrite  = 1'b1;
  pstrb   = 4'hF;
  paddr   = first_addr;
  pwdata  = first_data;
  next_cycle();
  penable = 1'b1;
  sample();
  check(pready, "first write of the pair has a wait state");
  first_err   = pslverr;
  first_cycle = cycle;
  next_cycle();
  penable = 1'b0;
  paddr   = second_addr;
  pwdata  = second_data;
  next_cycle();
  penable = 1'b1;
  sample();
  check(pready, "second write of the pair has a wait state");
  second_err = pslverr;
  next_cycle();
  psel    = 1'b0;
  penable = 1'b0;
endtask

task automatic test_request_race();
  regions_t       regions;
  profile_words_t words;
  bit             granted;
  bit             slot;
  logic [15:0]    number;
  profile_t       prof;
  bit             enable_err;
  bit             region_err;
  int unsigned    beat_cycle;
  int unsigned    enable_cycle;
  logic [31:0]    aborted;

  regions = make_regions();
  words   = make_profile(8, 6, 4'h0, 1);
  reset_dut();
  configure(words, regions);

  // ENABLE cleared or set around the beat
  enable_race(1'b1, -1, 1'b0, "ENABLE cleared one cycle before the beat");
  enable_race(1'b1, 0, 1'b1, "ENABLE cleared in the beat cycle");
  enable_race(1'b1, 1, 1'b1, "ENABLE cleared one cycle after the beat");
  enable_race(1'b1, 2, 1'b1, "ENABLE cleared in the request cycle");
  enable_race(1'b0, -1, 1'b1, "ENABLE set one cycle before the beat");
  enable_race(1'b0, 0, 1'b0, "ENABLE set in the beat cycle");
  enable_race(1'b0, 1, 1'b0, "ENABLE set one cycle after the beat");
  enable_race(1'b0, 2, 1'b0, "ENABLE set in the request cycle");

  // Slot released around the beat
  release_race(0, 1'b1, "slot FREE from the beat cycle");
  release_race(1, 1'b0, "slot FREE one cycle after the beat");
  release_race(2, 1'b0, "slot FREE from the request cycle");

  // Requests one and two cycles apart
  request_pair(1, 1'b0, "back-to-back requests, both slots FREE");
  request_pair(1, 1'b1, "back-to-back requests, one slot FREE");
  request_pair(2, 1'b0, "requests two cycles apart, both slots FREE");
  request_pair(2, 1'b1, "requests two cycles apart, one slot FREE");
  request_pair(3, 1'b1, "requests three cycles apart, one slot FREE");

  // STATUS around the grant
  write_ok(CTRL, CTRL_ENABLE);
  status_race(1, 32'h01, "STATUS set up one cycle after the beat");
  status_race(2, 32'h00, "STATUS set up in the grant cycle");
  status_race(3, 32'h02, "STATUS set up after the grant");

  // A region write in the grant cycle of a frame whose beat saw ENABLE set
  // is refused, because that frame holds a slot from its beat on.
  write_ok(CTRL, CTRL_ENABLE);
  fork
    begin
      repeat (2) next_cycle();
      apb_write_pair(CTRL, 32'h0, CUBE_SIZE, regions.cube_size + 32'h1000, enable_err,
                     region_err, enable_cycle);
    end
    begin
      repeat (3) next_cycle();
      beat_cycle = cycle + 1;
      pulse_start(granted, slot, number, prof);
    end
  join
  check_eq(enable_cycle - beat_cycle, 32'h0, "ENABLE clear placement");
  check(!enable_err, "ENABLE clear refused");
  check(granted && !slot, "frame granted after ENABLE was cleared");
  check(region_err, "region write in the grant cycle not refused");
  read_expect(CUBE_SIZE, regions.cube_size);
  read_expect(STATUS, 32'h02);
  drain_slot(1'b0);
  read_expect(STATUS, 32'h01);
  write_ok(CUBE_SIZE, regions.cube_size + 32'h1000);
  write_ok(CUBE_SIZE, regions.cube_size);
  write_ok(ERR_STATUS, '1);
  write_ok(IRQ_STATUS, '1);

  // Grant while the other slot drains an aborted frame
  write_ok(CTRL, CTRL_ENABLE);
  read_value(FRAMES_ABORTED, aborted);
  pulse_start(granted, slot, number, prof);
  check(granted && !slot, "frame in slot 0");
  pulse_abort(1'b0);
  pulse_start(granted, slot, number, prof);
  check(granted && slot, "frame in slot 1 while slot 0 drains");
  expect_slot_states(SLOT_FRONT, SLOT_FRONT, "slot 0 draining, slot 1 writing");
  check_eq(ctx[1].frame, number, "slot 1 frame number");
  pulse_front_done(1'b1);
  sample();
  check(dop_frame_valid && dop_frame_slot, "newer frame offered past the draining slot");
  pulse_abort_done(1'b0);
  expect_slot_states(SLOT_FREE, SLOT_BACK, "slot 0 drained");
  take_doppler(1'b1);
  read_expect(FRAMES_ABORTED, aborted + 1);
  read_expect(FRAMES_DROPPED, race_dropped);
endtask

// UNIT READ AND APB ACCESS OF ONE TABLE IN ONE CYCLE
function automatic logic [31:0] unit_data_of(int table_id);
  unique case (table_id)
    0:       return 32'(rwin_data);
    1:       return 32'(dwin_data);
    2:       return cal_data;
    default: return 32'(map_data);
  endcase
endfunction

function automatic bit both_ports_enabled(int table_id);
  unique case (table_id)
    0:       return u_dut.u_tables.u_rwin.unit_rd_en_i && u_dut.u_tables.u_rwin.apb_en_i;
    1:       return u_dut.u_tables.u_dwin.unit_rd_en_i && u_dut.u_tables.u_dwin.apb_en_i;
    2:       return u_dut.u_tables.u_cal.unit_rd_en_i && u_dut.u_tables.u_cal.apb_en_i;
    default: return u_dut.u_tables.u_map.unit_rd_en_i && u_dut.u_tables.u_map.apb_en_i;
  endcase
endfunction

task automatic set_unit_read(int table_id, bit enable, bit bank, int index);
  unique case (table_id)
    0: begin
      rwin_rd_en = enable;
      rwin_bank  = bank;
      rwin_addr  = RANGE_W'(index);
    end
    1: begin
      dwin_rd_en = enable;
      dwin_bank  = bank;
      dwin_addr  = LOOP_W'(index);
    end
    2: begin
      cal_rd_en = enable;
      cal_bank  = bank;
      cal_addr  = VCH_W'(index);
    end
    default: begin
      map_rd_en = enable;
      map_bank  = bank;
      map_addr  = VCH_W'(index);
    end
  endcase
endtask

// The unit reads the locked bank in the access cycle of an APB read or
// write of the other bank, at the same index.
task automatic shared_access(int table_id, bit locked_bank, int index, bit write,
                             logic [31:0] wdata, string what);
  logic [31:0] unit_data;
  bit          both;
  logic [15:0] addr;

  addr = TABLE_BASE[table_id][!locked_bank] + 16'(4 * index);
  fork
    apb(write, addr, wdata);
    begin
      wait (psel && penable);
      set_unit_read(table_id, 1'b1, locked_bank, index);
      sample();
      both = both_ports_enabled(table_id);
      next_cycle();
      set_unit_read(table_id, 1'b0, locked_bank, index ^ 1);
      sample();
      unit_data = unit_data_of(table_id);
    end
  join
  check(both, {what, ": unit and APB not in one cycle"});
  check(!apb_err, {what, ": APB access refused"});
  check_eq(apb_waits, write ? 0 : 1, {what, ": wait states"});
  if (!write) begin
    check_eq(apb_rdata, table_value(table_id, !locked_bank, index) & TABLE_MASK[table_id],
             {what, ": APB word"});
  end
  check_eq(unit_data, table_value(table_id, locked_bank, index) & TABLE_MASK[table_id],
           {what, ": unit word"});
  sample();
  check_eq(unit_data_of(table_id), unit_data, {what, ": unit word held"});
endtask

task automatic test_table_share();
  regions_t       regions;
  profile_words_t words;
  bit             granted;
  bit             slot;
  logic [15:0]    number;
  profile_t       prof;
  int             indices[3];
  logic [3:0]     banks;

  regions = make_regions();
  reset_dut();

  for (int t = 0; t < 4; t++) begin
    indices = '{0, TABLE_LENGTH[t] / 2 + 1, TABLE_LENGTH[t] - 1};
    foreach (indices[i]) begin
      for (int b = 0; b < 2; b++) begin
        table_write(t, b[0], indices[i], table_value(t, b[0], indices[i]));
      end
    end
  end

  // Each bank in turn is locked by a frame and read by the unit while APB
  // reads and then rewrites the other bank
  for (int round = 0; round < 2; round++) begin
    banks = round[0] ? 4'b1010 : 4'b0101;
    words = make_profile(7, 5, banks, round);
    configure(words, regions);
    pulse_start(granted, slot, number, prof);
    check(granted && !slot, "frame locking the banks granted");
    for (int t = 0; t < 4; t++) begin
      indices = '{0, TABLE_LENGTH[t] / 2 + 1, TABLE_LENGTH[t] - 1};
      foreach (indices[i]) begin
        string what;
        logic [31:0] fresh;
        what  = $sformatf("table %0d bank %0d entry %0d", t, !banks[t], indices[i]);
        fresh = ~table_value(t, !banks[t], indices[i]);
        shared_access(t, banks[t], indices[i], 1'b0, '0, {what, " read"});
        shared_access(t, banks[t], indices[i], 1'b1, fresh, {what, " write"});
        read_expect(TABLE_BASE[t][!banks[t]] + 16'(4 * indices[i]), fresh & TABLE_MASK[t]);
        table_write(t, !banks[t], indices[i], table_value(t, !banks[t], indices[i]));
      end
    end
    drain_slot(1'b0);
  end
endtask

// REGION WRITE AGAINST A REFUSED FRAME REQUEST
// With ENABLE at 0 the frame is refused, and the region write lands. Cube 1
// moves from above cube 0 to below it, so the regions are valid before and
// after the write. A check that took the new base of cube 1 with its old end
// would see cube 1 covering cube 0. The disabled reason is kept out of
// IRQ_STATUS.ERROR, so an invalid_config bit set by such a check raises it.
task automatic region_race(regions_t old_regions, regions_t new_regions, int offset, string what);
  bit          granted;
  bit          slot;
  logic [15:0] number;
  profile_t    prof;
  int unsigned beat_cycle;
  logic [31:0] status;

  write_ok(ERR_STATUS, '1);
  write_ok(IRQ_STATUS, '1);
  fork
    begin
      repeat (offset + 2) next_cycle();
      apb(1'b1, CUBE0_BASE_LO + 16'hC, 32'(new_regions.cube_base[1][39:32]));
    end
    begin
      repeat (3) next_cycle();
      beat_cycle = cycle + 1;
      pulse_start(granted, slot, number, prof);
    end
  join
  check(!apb_err, {what, ": region write refused"});
  check_eq(apb_done_cycle - beat_cycle, 32'(offset), {what, ": write placement"});
  check(!granted, {what, ": granted while disabled"});
  read_value(ERR_STATUS, status);
  check_eq(status[ERR_DISABLED:ERR_INVALID], 3'b100, {what, ": refusal reasons"});
  read_expect(IRQ_STATUS, 32'(1) << IRQ_FRAME_DROPPED);
  write_ok(CUBE0_BASE_LO + 16'hC, 32'(old_regions.cube_base[1][39:32]));
  write_ok(ERR_STATUS, '1);
  write_ok(IRQ_STATUS, '1);
endtask

task automatic test_region_race();
  regions_t       old_regions;
  regions_t       new_regions;
  profile_words_t words;

  old_regions = make_regions();
  new_regions = old_regions;
  new_regions.cube_base[1] = 40'h00_0000_0000;
  words = make_profile(8, 6, 4'h0, 1);
  check(reference_valid(words, old_regions), "regions before the write are valid");
  check(reference_valid(words, new_regions), "regions after the write are valid");
  reset_dut();
  configure(words, old_regions);
  write_ok(CTRL, 32'h0);
  write_ok(ERR_ENABLE, 32'h003F_0FFF & ~(32'(1) << ERR_DISABLED));

  region_race(old_regions, new_regions, -2, "cube 1 base written two cycles before the beat");
  region_race(old_regions, new_regions, -1, "cube 1 base written one cycle before the beat");
  region_race(old_regions, new_regions, 0, "cube 1 base written in the beat cycle");
  region_race(old_regions, new_regions, 1, "cube 1 base written one cycle after the beat");
  region_race(old_regions, new_regions, 2, "cube 1 base written in the request cycle");
  read_expect(FRAMES_DROPPED, 5);
endtask

// TABLE ACCESS AGAINST A GRANT
// The profile selects bank 1 of every table. A frame granted at its beat
// locks those banks from the cycle after the beat, so an access whose first
// access cycle is the beat's or earlier is performed and a later one is
// refused with the entry unchanged. A refused frame locks nothing. The
// offset is the first access cycle less the beat cycle.
localparam int unsigned RACE_ENTRY[4] = '{40, 5, 5, 5};

task automatic table_race(int table_id, bit write, int offset, bit expect_grant, string what);
  bit          granted;
  bit          slot;
  logic [15:0] number;
  profile_t    prof;
  int unsigned beat_cycle;
  logic [15:0] addr;
  logic [31:0] old_entry;
  logic [31:0] new_entry;
  logic [31:0] stored;
  bit          locked;

  addr      = TABLE_BASE[table_id][1] + 16'(4 * RACE_ENTRY[table_id]);
  old_entry = 32'h1357_0A15 ^ 32'(2 * (offset + 4));
  new_entry = ~old_entry;
  locked    = expect_grant && (offset >= 1);
  table_write(table_id, 1'b1, RACE_ENTRY[table_id], old_entry);

  fork
    begin
      repeat (offset + 3) next_cycle();
      apb(write, addr, new_entry);
    end
    begin
      repeat (4) next_cycle();
      beat_cycle = cycle + 1;
      pulse_start(granted, slot, number, prof);
    end
  join
  check_eq(apb_done_cycle - apb_waits - beat_cycle, 32'(offset), {what, ": access placement"});
  check_eq(granted, expect_grant, {what, ": grant"});
  check_eq(apb_waits, write ? 0 : 1, {what, ": wait states"});
  check_eq(apb_err, locked, {what, ": PSLVERR"});
  if (!write) begin
    check_eq(apb_rdata, locked ? '0 : old_entry & TABLE_MASK[table_id], {what, ": read data"});
  end
  if (granted) begin
    drain_slot(slot);
  end

  stored = (write && !locked) ? new_entry : old_entry;
  apb(1'b0, addr, '0);
  check(!apb_err, {what, ": entry read refused after the frame"});
  check_eq(apb_rdata, stored & TABLE_MASK[table_id], {what, ": entry"});
  write_ok(ERR_STATUS, '1);
  write_ok(IRQ_STATUS, '1);
endtask

function automatic string access_name(bit write);
  if (write) begin
    return "write";
  end
  return "read";
endfunction

function automatic string table_name(int table_id);
  unique case (table_id)
    0:       return "range window";
    1:       return "Doppler window";
    2:       return "calibration";
    default: return "channel map";
  endcase
endfunction

task automatic test_table_race();
  regions_t    regions;
  bit          granted;
  bit          slot;
  logic [15:0] number;
  profile_t    prof;

  regions = make_regions();
  reset_dut();
  configure(make_profile(7, 5, 4'hF, 1), regions);

  // Granted frame
  for (int t = 0; t < 4; t++) begin
    for (int w = 1; w >= 0; w--) begin
      for (int offset = -2; offset <= 4; offset++) begin
        table_race(t, w[0], offset, 1'b1,
                   $sformatf("%s bank 1 %s at beat plus %0d", table_name(t),
                             access_name(w[0]), offset));
      end
    end
  end

  // Frame refused as disabled
  write_ok(CTRL, 32'h0);
  for (int t = 0; t < 4; t++) begin
    for (int w = 1; w >= 0; w--) begin
      for (int offset = 1; offset <= 2; offset++) begin
        table_race(t, w[0], offset, 1'b0,
                   $sformatf("%s bank 1 %s at beat plus %0d, frame disabled", table_name(t),
                             access_name(w[0]), offset));
      end
    end
  end

  // Frame refused for want of a slot, while both slots hold bank 0
  write_staging(make_profile(7, 5, 4'h0, 2));
  write_ok(CTRL, CTRL_ENABLE | CTRL_COMMIT);
  pulse_start(granted, slot, number, prof);
  check(granted && !slot, "bank 0 frame in slot 0");
  pulse_start(granted, slot, number, prof);
  check(granted && slot, "bank 0 frame in slot 1");
  write_ok(STAGING + 16'h20, 32'hF);
  write_ok(CTRL, CTRL_ENABLE | CTRL_COMMIT);
  for (int t = 0; t < 4; t++) begin
    for (int w = 1; w >= 0; w--) begin
      for (int offset = 1; offset <= 2; offset++) begin
        table_race(t, w[0], offset, 1'b0,
                   $sformatf("%s bank 1 %s at beat plus %0d, no free slot", table_name(t),
                             access_name(w[0]), offset));
      end
    end
  end
  drain_slot(1'b0);
  drain_slot(1'b1);
  read_expect(FRAMES_DROPPED, 32);
endtask

// SIZE WRITE AGAINST A REFUSED FRAME
// With ENABLE at 0 the frame is refused as disabled, and CUBE_SIZE is
// written around its beat between a size that holds the cube and one that
// does not. invalid_config follows the size of the beat's cycle. The offset
// is the access cycle of the write less the beat cycle.
task automatic size_race(logic [31:0] from_size, logic [31:0] to_size, bit from_valid,
                         int offset, string what);
  bit          granted;
  bit          slot;
  logic [15:0] number;
  profile_t    prof;
  int unsigned beat_cycle;
  logic [31:0] status;
  bit          valid_at_beat;

  write_ok(CUBE_SIZE, from_size);
  write_ok(ERR_STATUS, '1);
  write_ok(IRQ_STATUS, '1);
  fork
    begin
      repeat (offset + 3) next_cycle();
      apb(1'b1, CUBE_SIZE, to_size);
    end
    begin
      repeat (4) next_cycle();
      beat_cycle = cycle + 1;
      pulse_start(granted, slot, number, prof);
    end
  join
  check(!apb_err, {what, ": size write refused"});
  check_eq(apb_done_cycle - beat_cycle, 32'(offset), {what, ": write placement"});
  check(!granted, {what, ": granted while disabled"});
  valid_at_beat = (offset <= -1) ? !from_valid : from_valid;
  read_value(ERR_STATUS, status);
  check_eq(status[ERR_DISABLED:ERR_INVALID], {2'b10, !valid_at_beat}, {what, ": refusal reasons"});
  write_ok(ERR_STATUS, '1);
  write_ok(IRQ_STATUS, '1);
endtask

task automatic test_size_race();
  regions_t       regions;
  regions_t       cramped;
  profile_words_t words;

  regions = make_regions();
  cramped = regions;
  cramped.cube_size = 32'h1000;
  words = make_profile(7, 5, 4'h0, 1);
  check(reference_valid(words, regions), "regions with the full size are valid");
  check(!reference_valid(words, cramped), "regions with the cramped size are invalid");
  reset_dut();
  configure(words, regions);
  write_ok(CTRL, 32'h0);

  for (int offset = -3; offset <= 3; offset++) begin
    size_race(regions.cube_size, cramped.cube_size, 1'b1, offset,
              $sformatf("CUBE_SIZE made too small at beat plus %0d", offset));
    size_race(cramped.cube_size, regions.cube_size, 1'b0, offset,
              $sformatf("CUBE_SIZE made large enough at beat plus %0d", offset));
  end
  read_expect(FRAMES_DROPPED, 14);
endtask

// COMMIT AGAINST A FRAME REQUEST AND A TABLE ACCESS
// The committed profile selects bank 0 of every table and the staged one
// bank 1, and CUBE_SIZE holds the cube of one of the two only. A frame is
// answered on the profile committed as of its beat's cycle, and only a
// granted frame locks the banks of that profile. Offsets count from the beat
// cycle.

// One transfer set up in the given cycle, driven here so that two transfers
// can follow each other with no idle cycle
task automatic apb_at(int unsigned setup_cycle, bit write, logic [15:0] addr, logic [31:0] wdata,
                      output bit err, output logic [31:0] rdata, output int unsigned access_cycle,
                      output int unsigned waits);
  while (cycle < setup_cycle) begin
    next_cycle();
  end
  check_eq(cycle, setup_cycle, $sformatf("transfer to 0x%04h set up late", addr));
  psel    = 1'b1;
  penable = 1'b0;
  pwrite  = write;
  paddr   = addr;
  pwdata  = write ? wdata : 32'hDEAD_BEEF;
  pstrb   = write ? 4'hF : 4'h0;
  next_cycle();
  penable      = 1'b1;
  access_cycle = cycle;
  forever begin
    sample();
    if (pready) begin
      break;
    end
    next_cycle();
  end
  err   = pslverr;
  rdata = prdata;
  waits = cycle - access_cycle;
  next_cycle();
  psel    = 1'b0;
  penable = 1'b0;
endtask

// Frame-start beat in the given cycle, with the early grant decision read in
// the cycle before the request
task automatic beat_at(int unsigned beat_cycle, output bit early, output bit granted,
                       output bit slot, output profile_t prof);
  while (cycle < beat_cycle) begin
    next_cycle();
  end
  frame_beat = 1'b1;
  next_cycle();
  frame_beat = 1'b0;
  repeat (FRAME_REQ_LATENCY - 2) next_cycle();
  sample();
  early = u_dut.frame_grant_next;
  next_cycle();
  sample();
  granted = frame_grant;
  slot    = frame_slot;
  prof    = frame_prof;
  next_cycle();
endtask

task automatic expect_reasons(logic [2:0] reasons, string what);
  logic [31:0] status;

  race_dropped += (reasons != '0) ? 1 : 0;
  read_value(ERR_STATUS, status);
  check_eq(status[ERR_DISABLED:ERR_INVALID], reasons, {what, ": refusal reasons"});
  read_expect(FRAMES_DROPPED, race_dropped);
  write_ok(ERR_STATUS, '1);
  write_ok(IRQ_STATUS, '1);
endtask

// Commit the profile back and stage the other one again
task automatic restore_profiles(profile_words_t committed, profile_words_t staged);
  for (int k = 0; k < PROFILE_WORDS; k++) begin
    if (committed[k] != staged[k]) begin
      write_ok(STAGING + 16'(4 * k), committed[k]);
    end
  end
  write_ok(CTRL, CTRL_ENABLE | CTRL_COMMIT);
  for (int k = 0; k < PROFILE_WORDS; k++) begin
    if (committed[k] != staged[k]) begin
      write_ok(STAGING + 16'(4 * k), staged[k]);
    end
  end
endtask

// The offsets are the access cycle of the COMMIT and the first access cycle
// of the table access. Both share the bus, so the later one is set up no
// earlier than the cycle after the earlier one completes.
task automatic commit_at_beat(profile_words_t old_words, profile_words_t new_words,
                              regions_t regions, int commit_offset, int table_id, bit write,
                              int access_offset, string what);
  int unsigned    beat_cycle;
  int unsigned    commit_cycle;
  int unsigned    commit_waits;
  int unsigned    access_cycle;
  int unsigned    access_waits;
  bit             commit_err;
  bit             access_err;
  logic [31:0]    commit_rdata;
  logic [31:0]    access_rdata;
  bit             early;
  bit             granted;
  bit             slot;
  profile_t       prof;
  bit             new_at_beat;
  profile_words_t at_beat;
  bit             expect_grant;
  bit             locked;
  logic [15:0]    addr;
  logic [31:0]    old_entry;
  logic [31:0]    new_entry;
  logic [31:0]    stored;

  new_at_beat  = commit_offset <= -1;
  at_beat      = new_at_beat ? new_words : old_words;
  expect_grant = reference_valid(at_beat, regions);
  locked       = expect_grant && new_at_beat && (access_offset >= 1);
  addr         = TABLE_BASE[table_id][1] + 16'(4 * RACE_ENTRY[table_id]);
  old_entry    = 32'h2468_0B1D ^ 32'(64 * (commit_offset + 4) + 2 * (access_offset + 4));
  new_entry    = ~old_entry;
  table_write(table_id, 1'b1, RACE_ENTRY[table_id], old_entry);
  read_expect(COMMITTED, old_words[0]);

  next_cycle();
  beat_cycle = cycle + 5;
  fork
    begin
      if (access_offset >= commit_offset + 2) begin
        apb_at(beat_cycle + commit_offset - 1, 1'b1, CTRL, CTRL_ENABLE | CTRL_COMMIT, commit_err,
               commit_rdata, commit_cycle, commit_waits);
        apb_at(beat_cycle + access_offset - 1, write, addr, new_entry, access_err, access_rdata,
               access_cycle, access_waits);
      end else begin
        apb_at(beat_cycle + access_offset - 1, write, addr, new_entry, access_err, access_rdata,
               access_cycle, access_waits);
        apb_at(beat_cycle + commit_offset - 1, 1'b1, CTRL, CTRL_ENABLE | CTRL_COMMIT, commit_err,
               commit_rdata, commit_cycle, commit_waits);
      end
    end
    beat_at(beat_cycle, early, granted, slot, prof);
  join

  check(!commit_err, {what, ": COMMIT refused"});
  check_eq(commit_cycle - beat_cycle, 32'(commit_offset), {what, ": COMMIT placement"});
  check_eq(access_cycle - beat_cycle, 32'(access_offset), {what, ": access placement"});
  check_eq(early, expect_grant, {what, ": early decision"});
  check_eq(granted, expect_grant, {what, ": grant"});
  if (granted) begin
    check(!slot, {what, ": slot"});
    check_eq(prof, profile_of(at_beat), {what, ": profile at the request"});
  end
  check_eq(access_waits, write ? 0 : 1, {what, ": wait states"});
  check_eq(access_err, locked, {what, ": PSLVERR"});
  if (!write) begin
    check_eq(access_rdata, locked ? '0 : old_entry & TABLE_MASK[table_id], {what, ": read data"});
  end
  if (granted) begin
    drain_slot(slot);
  end

  stored = (write && !locked) ? new_entry : old_entry;
  apb(1'b0, addr, '0);
  check(!apb_err, {what, ": entry read refused after the frame"});
  check_eq(apb_rdata, stored & TABLE_MASK[table_id], {what, ": entry"});
  expect_reasons({2'b00, !expect_grant}, what);
  restore_profiles(old_words, new_words);
endtask

// Runs every pair of offsets that one bus can place
task automatic commit_at_beat_case(profile_words_t old_words, profile_words_t new_words,
                                   regions_t regions, string name, inout int unsigned runs);
  bit placeable;

  configure(old_words, regions);
  write_staging(new_words);
  for (int commit_offset = -3; commit_offset <= 1; commit_offset++) begin
    for (int access_offset = -2; access_offset <= 3; access_offset++) begin
      for (int w = 1; w >= 0; w--) begin
        placeable = (access_offset >= commit_offset + 2)
                 || (access_offset <= commit_offset - (w[0] ? 2 : 3));
        if (placeable) begin
          commit_at_beat(old_words, new_words, regions, commit_offset, int'(runs % 4), w[0],
                         access_offset,
                         $sformatf("%s, COMMIT at beat %0d, %s bank 1 %s at beat %0d", name,
                                   commit_offset, table_name(int'(runs % 4)), access_name(w[0]),
                                   access_offset));
          runs++;
        end
      end
    end
  end
endtask

// Two requests the gap apart. The first frame gets the profile on bank 0 and
// the second the one committed in the first beat's cycle, on bank 1. With
// slot 0 held the first frame takes slot 1 and the second is refused, so its
// early decision must count the slot of the first grant and lock nothing. A
// table write to bank 1 in the cycle after the second beat shows the lock.
task automatic request_after_grant(profile_words_t first, profile_words_t second, int gap,
                                   bit hold, bit abort_first, int table_id, string what);
  bit             early[2];
  bit             granted[2];
  bit             slot[2];
  logic [15:0]    number[2];
  profile_t       prof[2];
  bit             held_granted;
  bit             held_slot;
  logic [15:0]    held_number;
  profile_t       held_prof;
  int             decided;
  int             answered;
  int             last;
  int unsigned    beat_cycle;
  bit             commit_err;
  bit             write_err;
  logic [31:0]    rdata;
  int unsigned    commit_cycle;
  int unsigned    write_cycle;
  int unsigned    waits;
  logic [15:0]    addr;
  logic [31:0]    old_entry;
  logic [31:0]    new_entry;

  addr      = TABLE_BASE[table_id][1] + 16'(4 * RACE_ENTRY[table_id]);
  old_entry = 32'h0F1E_2D3C ^ 32'(16 * gap + 4 * hold + 2 * abort_first);
  new_entry = ~old_entry;
  table_write(table_id, 1'b1, RACE_ENTRY[table_id], old_entry);
  if (hold) begin
    pulse_start(held_granted, held_slot, held_number, held_prof);
    check(held_granted && !held_slot, {what, ": held frame in slot 0"});
  end
  read_expect(COMMITTED + 16'h20, first[8]);

  next_cycle();
  beat_cycle = cycle + 3;
  last       = (gap + FRAME_REQ_LATENCY > 3) ? gap + FRAME_REQ_LATENCY : 3;
  decided    = 0;
  answered   = 0;
  fork
    begin
      apb_at(beat_cycle - 1, 1'b1, CTRL, CTRL_ENABLE | CTRL_COMMIT, commit_err, rdata,
             commit_cycle, waits);
      apb_at(beat_cycle + gap, 1'b1, addr, new_entry, write_err, rdata, write_cycle, waits);
    end
    begin
      while (cycle < beat_cycle) begin
        next_cycle();
      end
      // The first frame is aborted in the first cycle it is FRONT
      for (int c = 0; c <= last; c++) begin
        frame_beat         = (c == 0) || (c == gap);
        frame_abort        = abort_first && (c == FRAME_REQ_LATENCY + 1);
        frame_abort_slot   = hold;
        frame_abort_reason = '0;
        frame_abort_reason.early_start = frame_abort;
        sample();
        if (frame_start_next && decided < 2) begin
          early[decided] = u_dut.frame_grant_next;
          decided++;
        end
        if (frame_start && answered < 2) begin
          granted[answered] = frame_grant;
          slot[answered]    = frame_slot;
          number[answered]  = frame_num;
          prof[answered]    = frame_prof;
          answered++;
        end
        next_cycle();
      end
      frame_beat         = 1'b0;
      frame_abort        = 1'b0;
      frame_abort_reason = '0;
    end
  join

  check_eq(commit_cycle, beat_cycle, {what, ": COMMIT placement"});
  check(!commit_err, {what, ": COMMIT refused"});
  check_eq(write_cycle - beat_cycle, 32'(gap + 1), {what, ": write placement"});
  check(decided == 2 && answered == 2, {what, ": two requests"});
  check(early[0] && granted[0], {what, ": first frame granted"});
  check_eq(slot[0], hold, {what, ": first slot"});
  check_eq(prof[0], profile_of(first), {what, ": first profile"});
  check_eq(early[1], !hold, {what, ": second early decision"});
  check_eq(granted[1], !hold, {what, ": second grant"});
  if (!hold) begin
    check(slot[1], {what, ": second slot"});
    check_eq(number[1], number[0] + 1'b1, {what, ": second frame number"});
    check_eq(prof[1], profile_of(second), {what, ": second profile"});
  end
  check_eq(write_err, !hold, {what, ": PSLVERR of the bank 1 write"});
  expect_slot_states(SLOT_FRONT, SLOT_FRONT, {what, ": both slots taken"});

  if (abort_first) begin
    pulse_abort_done(hold);
  end else begin
    drain_slot(hold);
  end
  drain_slot(!hold);
  read_expect(addr, (hold ? new_entry : old_entry) & TABLE_MASK[table_id]);
  expect_reasons({1'b0, hold, 1'b0}, what);
  restore_profiles(first, second);
endtask

task automatic test_commit_at_beat();
  regions_t       regions;
  regions_t       cramped;
  profile_words_t short_frame;
  profile_words_t long_frame;
  profile_words_t first;
  profile_words_t second;
  int unsigned    runs;
  int             table_id;

  regions = make_regions();
  cramped = regions;
  cramped.cube_size = 32'(NUM_VCH * 4) << 12;
  short_frame = make_profile(7, 5, 4'h0, 1);
  long_frame = make_profile(8, 5, 4'hF, 1);
  check(reference_valid(short_frame, cramped), "N of 128 fits the cramped cube");
  check(!reference_valid(long_frame, cramped), "N of 256 overflows the cramped cube");
  reset_dut();
  runs = 0;

  // Committed profile fits, staged one overflows
  commit_at_beat_case(short_frame, long_frame, cramped, "new profile overflows", runs);

  // Committed profile overflows, staged one fits
  short_frame = make_profile(7, 5, 4'hF, 1);
  long_frame  = make_profile(8, 5, 4'h0, 1);
  commit_at_beat_case(long_frame, short_frame, cramped, "new profile fits", runs);
  check_eq(runs, 68, "COMMIT and access pairs run");

  // Second request close behind a grant
  first  = make_profile(7, 5, 4'h0, 2);
  second = make_profile(7, 5, 4'hF, 2);
  configure(first, regions);
  write_staging(second);
  table_id = 0;
  for (int gap = 1; gap <= 3; gap++) begin
    for (int hold = 0; hold <= 1; hold++) begin
      for (int abort_first = 0; abort_first <= 1; abort_first++) begin
        request_after_grant(first, second, gap, hold[0], abort_first[0], table_id,
                            $sformatf("second request %0d after the first, %s%s", gap,
                                      hold[0] ? "slot 0 held" : "both slots FREE",
                                      abort_first[0] ? ", first aborted" : ""));
        table_id = (table_id + 1) % 4;
      end
    end
  end
endtask
