  // APB ACCESS AGAINST FRAME REQUEST
  // The frame request is the cycle of the first accepted frame-start beat, and the raced access is
  // timed by its first access cycle (PSEL and PENABLE high), which is also the one in which the
  // table lock is checked. Both come from one process with its own count.
  bit              access_monitor = 1'b0;
  logic     [15:0] access_addr = '0;
  longint unsigned access_clock = 0;
  longint unsigned access_request = 0;
  longint unsigned access_first = 0;
  int unsigned     access_requests = 0;
  int unsigned     access_count = 0;
  bit              access_open = 1'b0;
  logic            access_error = 1'b0;  // PSLVERR in the cycle with PREADY

  always @(posedge clk) begin
    bit frame_start;
    access_clock++;
    frame_start = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (tvalid[p] && tready[p] && tuser[p][TUSER_FRAME_BIT]) frame_start = 1'b1;
    end
    if (access_monitor && rst_n) begin
      if (psel && penable && paddr == access_addr && !access_open) begin
        access_first = access_clock;
        access_count++;
        access_open = 1'b1;
      end
      if (psel && penable && pready && paddr == access_addr) begin
        access_error = pslverr;
        access_open  = 1'b0;
      end
      if (frame_start) begin
        if (access_requests == 0) access_request = access_clock;
        access_requests++;
      end
    end
  end

  // One frame command and one access whose first access cycle is offset cycles after the frame's
  // beat. The host does not stop on a PSLVERR other than expected, so every case runs and the
  // caller reports the one seen. A chirp count of -1 sends the whole frame.
  task automatic race_access(string name, int frame, int chirps, int offset, logic [15:0] addr,
                             bit write, logic [31:0] wdata, bit expect_error,
                             output logic [31:0] rdata, output logic observed_error,
                             output logic [31:0] status);
    int unsigned delay = RACE_LEAD - 1 + offset;
    bit fatal_on_error = u_apb.fatal_on_error;
    longint distance;

    wait (!handler_busy && !irq);
    handler_enable = 1'b0;
    wait (!handler_busy);
    for (int p = 0; p < NUM_PORTS; p++) port_skew[p] = RACE_LEAD;
    access_addr = addr;
    access_requests = 0;
    access_count = 0;
    access_open = 1'b0;
    access_monitor = 1'b1;
    @(negedge clk);
    fork
      send_frame(frame, chirps);
      begin
        repeat (delay) @(negedge clk);
        u_apb.fatal_on_error = 1'b0;
        reg_access(addr, write, wdata, expect_error, rdata);
        u_apb.fatal_on_error = fatal_on_error;

        // The slot shows FRONT from the third cycle after the beat
        while (access_clock < access_request + 8 || access_requests == 0) @(posedge clk);
        reg_read(REG_STATUS, status);
        handler_enable = 1'b1;
      end
    join
    access_monitor = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) port_skew[p] = 0;
    observed_error = access_error;

    distance = longint'(access_first) - longint'(access_request);
    $fwrite(events_fd, "access_race %0d offset %0d request %0d access %0d pslverr %0d\n", segment,
            distance, access_request, access_first, observed_error);
    if (access_requests != 1 || access_count != 1) begin
      fail($sformatf("%s: %0d frame-start cycles and %0d accesses seen, expected one each", name,
                     access_requests, access_count));
    end else if (distance != longint'(offset)) begin
      fail($sformatf("%s: first access cycle %0d cycles after the frame request, intended %0d",
                     name, distance, offset));
    end
  endtask

  // TABLE LOCK AGAINST GRANT
  // Every table bank of the committed profile is 1, and each case races one write or read of bank
  // 1 of one table against the beat of a frame that takes slot 0. The lock starts with the grant,
  // in the beat's cycle, and an access whose first access cycle is that cycle is still performed,
  // so the access must be performed up to offset 0 and refused from offset 1 on.
  //
  // Only the first case sends a whole frame, which the checker compares bit for bit. The other
  // cases send two chirps and then reset the block, which frees both slots and leaves the tables as
  // they were, so that the entry can be read back.
  localparam int unsigned LOCK_TABLES = 4;
  localparam logic [15:0] LOCK_ENTRY[LOCK_TABLES] = '{16'h50a0, 16'h6414, 16'h6c1c, 16'h7424};
  localparam logic [31:0] LOCK_MASK[LOCK_TABLES] = '{32'hffff, 32'hffff, 32'hffff_ffff, 32'h8f3f};
  localparam int LOCK_FIRST = -2;
  localparam int LOCK_LAST = 4;
  localparam int unsigned LOCK_CHIRPS = 2;

  logic [31:0] lock_entry[LOCK_TABLES];  // entry as last read back
  int unsigned lock_cases = 0;
  int unsigned lock_wrong = 0;

  function automatic string lock_table_name(int unsigned index);
    case (index)
      0: return "range window";
      1: return "Doppler window";
      2: return "calibration";
      default: return "channel map";
    endcase
  endfunction

  // A value in the entry's fields that differs from what it holds
  function automatic logic [31:0] lock_value(int unsigned index, int unsigned count);
    logic [31:0] value = (32'h2345_6789 + 32'(count) * 32'h0301_0507) & LOCK_MASK[index];
    if (index == 3) value |= 32'h8000;
    if (value == lock_entry[index]) value ^= 32'h1;
    return value;
  endfunction

  task automatic lock_restart();
    reset_block(1'b1, 5);
    leave_reset(1'b1);
    program_regions();
    program_profile();
    enable();
  endtask

  task automatic lock_case(int unsigned index, bit write, int offset, bit whole_frame);
    logic [15:0] addr = LOCK_ENTRY[index];
    logic [31:0] previous = lock_entry[index];
    logic [31:0] value = lock_value(index, lock_cases);
    logic [31:0] expected;
    logic [31:0] rdata;
    logic [31:0] status;
    logic [31:0] entry;
    logic observed_error;
    bit expect_error = offset >= 1;
    bit wrong = 1'b0;
    string kind = "read";
    string name;
    if (write) kind = "write";
    name = $sformatf("%s %s offset %0d", lock_table_name(index), kind, offset);

    race_access(name, whole_frame ? 0 : int'(lock_cases), whole_frame ? -1 : int'(LOCK_CHIRPS),
                offset, addr, write, value, expect_error, rdata, observed_error, status);
    lock_cases++;
    if (slot_state(status, 0) != 1) begin
      fail($sformatf("%s: STATUS %h, the frame did not take slot 0", name, status));
    end

    // Read the entry back once both slots are FREE
    if (whole_frame) begin
      wait_frames(1, 1_500_000);
      do begin
        repeat (20) @(posedge clk);
        reg_read(REG_STATUS, status);
      end while (status[4:1] != 4'b0 && cycle < 5_000_000);
    end else begin
      lock_restart();
    end
    reg_read(addr, entry);
    lock_entry[index] = entry;

    expected = (write && !expect_error) ? value : previous;
    $display("figure table lock %s: PSLVERR %0d (expected %0d), %s, %s", name, observed_error,
             expect_error, write ? $sformatf("wrote %h", value) : $sformatf("read %h", rdata),
             $sformatf("entry %h (before %h, expected %h)", entry, previous, expected));
    if (observed_error !== expect_error) begin
      fail($sformatf("%s: PSLVERR %0d, expected %0d", name, observed_error, expect_error));
      wrong = 1'b1;
    end
    if (entry !== expected) begin
      fail($sformatf("%s: entry %h after the access, expected %h", name, entry, expected));
      wrong = 1'b1;
    end
    if (!write && !observed_error && rdata !== previous) begin
      fail($sformatf("%s: read %h, the entry held %h", name, rdata, previous));
      wrong = 1'b1;
    end
    lock_wrong += wrong;
  endtask

  task automatic run_table_lock_race();
    logic [31:0] status;

    program_tables(1, staged[0][3:0], staged[0][7:4]);
    staged[8] = 32'hf;  // every bank 1
    program_profile();
    for (int unsigned t = 0; t < LOCK_TABLES; t++) reg_read(LOCK_ENTRY[t], lock_entry[t]);
    reg_read(REG_STATUS, status);
    if (status[4:1] != 4'b0) begin
      fail($sformatf("STATUS %h, a slot is taken before the first case", status));
    end

    // A late write of range window entry 40 must leave the frame's data as it was. The reset after
    // it ends the checker's segment, so the writes of later cases do not reach the frame's tables.
    lock_case(0, 1'b1, 1, 1'b1);
    lock_restart();

    for (int unsigned t = 0; t < LOCK_TABLES; t++) begin
      for (int write = 1; write >= 0; write--) begin
        for (int offset = LOCK_FIRST; offset <= LOCK_LAST; offset++) begin
          lock_case(t, write[0], offset, 1'b0);
        end
      end
    end
    $display("figure table lock: %0d of %0d cases wrong", lock_wrong, lock_cases);
    finish(0, 1);
  endtask

  // REGION WRITE AGAINST A REFUSED FRAME
  // ENABLE is 0 and the block idle, so every frame is refused as disabled and every region write
  // is taken. A CUBE_SIZE write races the beat, either to 4 KiB, too small for the cube, or back to
  // the full size. The refusal reasons are those of the regions in the beat's cycle, so a write
  // whose access cycle is that cycle or later must not change them.
  localparam logic [31:0] SIZE_TOO_SMALL = 32'h1000;
  localparam int SIZE_FIRST = -3;
  localparam int SIZE_LAST = 3;

  int unsigned size_wrong = 0;

  task automatic size_case(int frame, logic [31:0] from_size, logic [31:0] to_size, int offset);
    logic [31:0] dropped_before;
    logic [31:0] dropped;
    logic [31:0] error_status;
    logic [31:0] expected;
    logic [31:0] unused;
    logic [31:0] status;
    logic observed_error;
    logic [31:0] beat_size = (offset < 0) ? to_size : from_size;
    bit valid = beat_size == CUBE_SIZE;
    string name = $sformatf("CUBE_SIZE %h to %h offset %0d", from_size, to_size, offset);

    reg_write(REG_CUBE_SIZE, from_size);
    reg_write(REG_ERR_STATUS, REFUSAL_BITS);
    reg_read(REG_FRAMES_DROPPED, dropped_before);
    if (!valid) begin
      $fwrite(events_fd, "refuse_invalid %0d %0d cube_size %08h %08h\n", segment, requests,
              beat_size, POWER_SIZE);
    end
    race_access(name, frame, REFUSED_CHIRPS, offset, REG_CUBE_SIZE, 1'b1, to_size, 1'b0, unused,
                observed_error, status);
    repeat (GRANT_SETTLE) @(posedge clk);
    reg_read(REG_ERR_STATUS, error_status);
    reg_read(REG_FRAMES_DROPPED, dropped);

    expected = 32'h1 << ERR_DISABLED | (valid ? 32'h0 : 32'h1 << ERR_INVALID_CONFIG);
    $display("figure size write %s: PSLVERR %0d, ERR_STATUS[18:16] %b (expected %b), %s",
             name, observed_error, error_status[18:16], expected[18:16],
             $sformatf("FRAMES_DROPPED %0d to %0d", dropped_before, dropped));
    if (observed_error !== 1'b0 || (error_status & REFUSAL_BITS) != expected ||
        dropped != dropped_before + 1) begin
      fail($sformatf("%s: PSLVERR %0d, ERR_STATUS %h, FRAMES_DROPPED %0d to %0d, %s", name,
                     observed_error, error_status, dropped_before, dropped,
                     $sformatf("expected one refusal with bits [18:16] %b", expected[18:16])));
      size_wrong++;
    end
  endtask

  task automatic run_size_write_race();
    int frame = 0;
    disable_block();
    wait_idle(10_000);
    for (int offset = SIZE_FIRST; offset <= SIZE_LAST; offset++) begin
      size_case(frame++, CUBE_SIZE, SIZE_TOO_SMALL, offset);
      size_case(frame++, SIZE_TOO_SMALL, CUBE_SIZE, offset);
    end
    $display("figure size write: %0d of %0d cases wrong", size_wrong, frame);
    reg_write(REG_CUBE_SIZE, CUBE_SIZE);
    enable();
    send_frame(0);
    finish(1, 1 + frame);
  endtask
