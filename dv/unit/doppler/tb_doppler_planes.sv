module tb_doppler_planes;
  import sgr_pkg::*;

  localparam int unsigned NUM_BUFS = 3;
  localparam int unsigned BANK_WORDS = LOOPS_MAX * NUM_RX / 2;
  localparam int unsigned BUF_W = $clog2(NUM_BUFS);
  localparam int unsigned WORD_AW = $clog2(BANK_WORDS);
  localparam int unsigned WORD_W = AXI_DATA_W / 2;
  localparam int unsigned CODE_W = WORD_W + 9;
  localparam int unsigned NUM_BANKS = 6;
  localparam int unsigned ROLE_CYCLES = 3000;  // cycles before the buffers change roles

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [CODE_W-1:0] flip_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic                       fill_wr_en;
  logic        [   BUF_W-1:0] fill_wr_buf;
  logic        [         1:0] fill_wr_pair;
  logic        [ WORD_AW-1:0] fill_wr_addr;
  logic                       fill_wr_block;
  logic        [ WORD_AW-1:0] fill_wr_next_addr;
  logic        [ 4*WORD_W-1:0] fill_wr_data;
  logic                       cmp_rd_en;
  logic        [   BUF_W-1:0] cmp_rd_buf;
  logic        [         2:0] cmp_rd_bank;
  logic        [ WORD_AW-1:0] cmp_rd_addr;
  word_t                      cmp_rd_data;
  logic                       cmp_wr_en;
  logic        [   BUF_W-1:0] cmp_wr_buf;
  logic        [         2:0] cmp_wr_bank;
  logic        [ WORD_AW-1:0] cmp_wr_addr;
  word_t                      cmp_wr_data;
  logic                       cmp_wr2_en;
  logic        [   BUF_W-1:0] cmp_wr2_buf;
  logic        [         2:0] cmp_wr2_bank;
  logic        [ WORD_AW-1:0] cmp_wr2_addr;
  word_t                      cmp_wr2_data;
  logic                       wb_rd_en;
  logic        [   BUF_W-1:0] wb_rd_buf;
  logic        [         1:0] wb_rd_pair;
  logic        [ WORD_AW-1:0] wb_rd_addr;
  logic                       wb_rd_block;
  logic        [ WORD_AW-1:0] wb_rd_next_addr;
  logic        [ 4*WORD_W-1:0] wb_rd_data;
  ecc_inject_t                ecc_inject;
  ecc_event_t                 ecc_event;
  logic        [NUM_BUFS-1:0] ecc_double;

  sgr_doppler_planes #(
    .NUM_BUFS  (NUM_BUFS),
    .BANK_WORDS(BANK_WORDS)
  ) u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .fill_wr_en_i  (fill_wr_en),
    .fill_wr_buf_i (fill_wr_buf),
    .fill_wr_pair_i(fill_wr_pair),
    .fill_wr_addr_i(fill_wr_addr),
    .fill_wr_block_i(fill_wr_block),
    .fill_wr_next_addr_i(fill_wr_next_addr),
    .fill_wr_data_i(fill_wr_data),
    .cmp_rd_en_i   (cmp_rd_en),
    .cmp_rd_buf_i  (cmp_rd_buf),
    .cmp_rd_bank_i (cmp_rd_bank),
    .cmp_rd_addr_i (cmp_rd_addr),
    .cmp_rd_data_o (cmp_rd_data),
    .cmp_wr_en_i   (cmp_wr_en),
    .cmp_wr_buf_i  (cmp_wr_buf),
    .cmp_wr_bank_i (cmp_wr_bank),
    .cmp_wr_addr_i (cmp_wr_addr),
    .cmp_wr_data_i (cmp_wr_data),
    .cmp_wr2_en_i  (cmp_wr2_en),
    .cmp_wr2_buf_i (cmp_wr2_buf),
    .cmp_wr2_bank_i(cmp_wr2_bank),
    .cmp_wr2_addr_i(cmp_wr2_addr),
    .cmp_wr2_data_i(cmp_wr2_data),
    .wb_rd_en_i    (wb_rd_en),
    .wb_rd_buf_i   (wb_rd_buf),
    .wb_rd_pair_i  (wb_rd_pair),
    .wb_rd_addr_i  (wb_rd_addr),
    .wb_rd_block_i (wb_rd_block),
    .wb_rd_next_addr_i(wb_rd_next_addr),
    .wb_rd_data_o  (wb_rd_data),
    .ecc_inject_i  (ecc_inject),
    .ecc_event_o   (ecc_event),
    .ecc_double_o  (ecc_double)
  );

  // SETTINGS
  int unsigned seed = 1;
  int unsigned cycles = 30000;
  int unsigned inject_pct = 3;  // chance per cycle of arming an injection
  int unsigned double_pct = 40;  // share of injections with two bits
  int unsigned block_pct = 0;  // share of fill and write-back beats that are four-word blocks
  int unsigned second_pct = 0;  // chance per cycle of a write on the second compute port
  int unsigned past_pct = 0;  // share of injected bit numbers drawn past the code word
  bit past_word = 1'b0;  // directed injections past the code word ahead of the random run
  int errors = 0;

  function automatic int unsigned urand(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic word_t random_word();
    word_t value;
    for (int k = 0; k < WORD_W / 32; k++) value[32*k+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [ECC_BIT_W-1:0] random_bit();
    if (chance(past_pct)) return ECC_BIT_W'(urand(CODE_W, (1 << ECC_BIT_W) - 1));
    return ECC_BIT_W'(urand(0, CODE_W - 1));
  endfunction

  // A bit number past the code word flips nothing
  function automatic flip_t inject_mask(ecc_inject_t setting);
    flip_t mask;
    mask = '0;
    if (int'(setting.bit_a) < CODE_W) mask[setting.bit_a] = 1'b1;
    if (setting.two_bits && int'(setting.bit_b) < CODE_W) mask[setting.bit_b] = 1'b1;
    return mask;
  endfunction

  task automatic fail(string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
    if (errors >= 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endtask

  // SHADOW MEMORY
  // Every written word keeps its data as written, the bits that the
  // injection flipped in its code word and the port that wrote it.
  typedef enum int {
    PORT_FILL,
    PORT_COMPUTE,
    PORT_SECOND
  } port_t;

  word_t shadow_data[longint unsigned];
  flip_t shadow_flip[longint unsigned];
  port_t shadow_port[longint unsigned];
  longint unsigned written[NUM_BUFS][$];

  function automatic longint unsigned key(int unsigned buf_idx, int unsigned bank,
                                          int unsigned addr);
    return (longint'(buf_idx) << 32) | (longint'(bank) << 24) | longint'(addr);
  endfunction

  task automatic store(int unsigned buf_idx, int unsigned bank, int unsigned addr, word_t data,
                       flip_t flip, port_t port = PORT_FILL);
    longint unsigned k;
    k = key(buf_idx, bank, addr);
    if (!shadow_data.exists(k)) written[buf_idx].push_back(k);
    shadow_data[k] = data;
    shadow_flip[k] = flip;
    shadow_port[k] = port;
  endtask

  // Expected read result of a word: data, and 0 clean, 1 corrected, 2 double
  function automatic int outcome(longint unsigned k, output word_t data);
    flip_t flip;
    flip = shadow_flip[k];
    data = shadow_data[k];
    if ($countones(flip) == 2) begin
      data = data ^ flip[WORD_W-1:0];
      return 2;
    end
    return $countones(flip);
  endfunction

  // EXPECTED READS
  // Word 0 is the compute read, words 1 to 4 the write-back beat in group
  // order (words 3 and 4 only for a block).
  localparam int unsigned READ_WORDS = 5;

  typedef struct {
    bit              valid[READ_WORDS];
    word_t           want[READ_WORDS];
    int              result[READ_WORDS];
    int unsigned     buf_idx[READ_WORDS];
    longint unsigned key[READ_WORDS];
  } read_t;

  read_t pending                    [3];  // reads of the last three cycles, newest first
  bit    inject_armed = 1'b0;
  bit    inject_continuous = 1'b0;
  bit    spent = 1'b0;
  int    injections_expected = 0;
  bit    injected_expected_q = 1'b0;
  int    corrected_total = 0;
  int    double_total = 0;
  int    corrected_seen = 0;
  int    double_seen = 0;
  int    single_injected = 0;
  int    double_injected = 0;
  int    reads_total = 0;
  int    addr_checks = 0;
  int    second_writes = 0;
  int    second_lone_shots = 0;  // single shots into a second-port write alone
  int    second_paired_shots = 0;  // single shots into the lower bank of two compute writes
  int    second_continuous = 0;  // second-port writes flipped by a continuous injection
  int    second_corrected = 0;  // reads of second-port words, by outcome
  int    second_double = 0;
  int    second_addr_checks = 0;

  function automatic read_t no_reads();
    read_t r;
    for (int w = 0; w < READ_WORDS; w++) begin
      r.valid[w] = 1'b0;
      r.want[w] = '0;
      r.result[w] = 0;
      r.buf_idx[w] = 0;
      r.key[w] = 0;
    end
    return r;
  endfunction

  task automatic expect_read(ref read_t r, input int w, input longint unsigned k,
                             input int unsigned buf_idx);
    r.valid[w]   = 1'b1;
    r.result[w]  = outcome(k, r.want[w]);
    r.buf_idx[w] = buf_idx;
    r.key[w]     = k;
  endtask

  task automatic shift_pending(read_t now);
    pending[2] = pending[1];
    pending[1] = pending[0];
    pending[0] = now;
  endtask

  // STIMULUS AND CHECKS
  int unsigned role_fill = 0;
  int unsigned role_cmp = 1;
  int unsigned role_wb = 2;
  int unsigned role_timer = 0;

  task automatic drive_cycle();
    read_t now;
    flip_t flip;
    bit inject_on;
    bit cmp_on;
    bit cmp2_on;
    bit cmp_target;
    bit cmp2_target;
    bit fill_target;
    int unsigned rd_bank;
    int unsigned wr_bank;
    int unsigned wr2_bank;
    int unsigned wr_addr;
    int unsigned wr2_addr;
    word_t wr_data;
    word_t wr2_data;

    now = no_reads();

    // role rotation with a quiet cycle
    role_timer++;
    if (role_timer == ROLE_CYCLES) begin
      role_timer = 0;
      role_fill = (role_fill + 1) % NUM_BUFS;
      role_cmp = (role_cmp + 1) % NUM_BUFS;
      role_wb = (role_wb + 1) % NUM_BUFS;
      fill_wr_en <= 1'b0;
      cmp_wr_en  <= 1'b0;
      cmp_wr2_en <= 1'b0;
      cmp_rd_en  <= 1'b0;
      wb_rd_en   <= 1'b0;
      shift_pending(now);
      return;
    end

    // injection control as the control unit would drive it
    if (!inject_armed && chance(inject_pct)) begin
      inject_armed = 1'b1;
      inject_continuous = chance(5);
      ecc_inject.two_bits = chance(double_pct);
      ecc_inject.bit_a = random_bit();
      do ecc_inject.bit_b = random_bit(); while (ecc_inject.bit_b == ecc_inject.bit_a);
    end else if (inject_armed && (inject_continuous ? chance(10) : spent && chance(50))) begin
      inject_armed = 1'b0;
    end
    ecc_inject.armed = inject_armed;
    ecc_inject.continuous = inject_continuous;
    flip = inject_mask(ecc_inject);
    inject_on = inject_armed && (inject_continuous || !spent);
    if (!inject_armed) spent = 1'b0;

    // compute read and write in different banks, as the engine does
    cmp_rd_en <= 1'b0;
    cmp_wr_en <= 1'b0;
    cmp_wr2_en <= 1'b0;
    rd_bank = urand(0, NUM_BANKS - 1);
    wr_bank = (rd_bank + urand(1, NUM_BANKS - 1)) % NUM_BANKS;
    if (written[role_cmp].size() != 0 && chance(80)) begin
      longint unsigned k;
      k = written[role_cmp][$urandom%written[role_cmp].size()];
      rd_bank = int'((k >> 24) & 64'hff);
      wr_bank = (rd_bank + urand(1, NUM_BANKS - 1)) % NUM_BANKS;
      cmp_rd_en   <= 1'b1;
      cmp_rd_buf  <= BUF_W'(role_cmp);
      cmp_rd_bank <= 3'(rd_bank);
      cmp_rd_addr <= WORD_AW'(k & 64'hffffff);
      expect_read(now, 0, k, role_cmp);
    end
    cmp_on = chance(60);
    if (cmp_on) begin
      wr_data = random_word();
      wr_addr = urand(0, BANK_WORDS - 1);
    end

    // second compute write, alone or beside the first, in a third bank
    cmp2_on = 1'b0;
    if (second_pct != 0) cmp2_on = chance(second_pct);
    if (cmp2_on) begin
      do wr2_bank = urand(0, NUM_BANKS - 1); while (wr2_bank == rd_bank || wr2_bank == wr_bank);
      wr2_data = random_word();
      wr2_addr = urand(0, BANK_WORDS - 1);
    end

    // A single shot goes into a compute word ahead of the fill, and into the
    // lower bank where both compute ports write.
    cmp_target  = 1'b0;
    cmp2_target = 1'b0;
    if (inject_on && inject_continuous) begin
      cmp_target  = cmp_on;
      cmp2_target = cmp2_on;
    end else if (inject_on) begin
      if (cmp_on && cmp2_on) begin
        cmp_target  = (wr_bank < wr2_bank);
        cmp2_target = !cmp_target;
        if (cmp2_target) second_paired_shots++;
      end else if (cmp_on) begin
        cmp_target = 1'b1;
      end else if (cmp2_on) begin
        cmp2_target = 1'b1;
        second_lone_shots++;
      end
    end
    if (cmp2_on) second_writes++;
    if (cmp2_on && cmp2_target && inject_continuous) second_continuous++;

    if (cmp_on) begin
      cmp_wr_en   <= 1'b1;
      cmp_wr_buf  <= BUF_W'(role_cmp);
      cmp_wr_bank <= 3'(wr_bank);
      cmp_wr_addr <= WORD_AW'(wr_addr);
      cmp_wr_data <= wr_data;
      store(role_cmp, wr_bank, wr_addr, wr_data, cmp_target ? flip : '0, PORT_COMPUTE);
    end
    if (cmp2_on) begin
      cmp_wr2_en   <= 1'b1;
      cmp_wr2_buf  <= BUF_W'(role_cmp);
      cmp_wr2_bank <= 3'(wr2_bank);
      cmp_wr2_addr <= WORD_AW'(wr2_addr);
      cmp_wr2_data <= wr2_data;
      store(role_cmp, wr2_bank, wr2_addr, wr2_data, cmp2_target ? flip : '0, PORT_SECOND);
    end

    // fill beat
    fill_wr_en <= 1'b0;
    fill_wr_block <= 1'b0;
    fill_target = 1'b0;
    if (chance(50)) begin
      beat_t data;
      int unsigned addr;
      int unsigned pair;
      addr = urand(0, BANK_WORDS - 1);
      pair = urand(0, 2);
      data = {random_word(), random_word()};
      fill_target = inject_on && (inject_continuous || !(cmp_target || cmp2_target));
      fill_wr_en   <= 1'b1;
      fill_wr_buf  <= BUF_W'(role_fill);
      fill_wr_pair <= 2'(pair);
      fill_wr_addr <= WORD_AW'(addr);
      fill_wr_data <= (4 * WORD_W)'(data);
      store(role_fill, 2 * pair, addr, data[WORD_W-1:0], fill_target ? flip : '0);
      store(role_fill, 2 * pair + 1, addr, data[2*WORD_W-1:WORD_W],
            (fill_target && inject_continuous) ? flip : '0);
      // words 2 and 3 of a block go to the next bank pair at their own word
      if (block_pct != 0 && chance(block_pct)) begin
        beat_t high;
        int unsigned next_addr;
        int unsigned next_pair;
        next_addr = urand(0, BANK_WORDS - 1);
        next_pair = (pair + 1) % 3;
        high = {random_word(), random_word()};
        fill_wr_block     <= 1'b1;
        fill_wr_next_addr <= WORD_AW'(next_addr);
        fill_wr_data      <= {high, data};
        store(role_fill, 2 * next_pair, next_addr, high[WORD_W-1:0],
              (fill_target && inject_continuous) ? flip : '0);
        store(role_fill, 2 * next_pair + 1, next_addr, high[2*WORD_W-1:WORD_W],
              (fill_target && inject_continuous) ? flip : '0);
      end
    end
    if (cmp_target || cmp2_target || fill_target) begin
      spent = 1'b1;
      injections_expected++;
      if (ecc_inject.two_bits) double_injected++;
      else single_injected++;
    end

    // write-back beat
    wb_rd_en <= 1'b0;
    wb_rd_block <= 1'b0;
    if (written[role_wb].size() != 0 && chance(70)) begin
      longint unsigned k;
      int unsigned addr;
      int unsigned pair;
      k = written[role_wb][$urandom%written[role_wb].size()];
      addr = int'(k & 64'hffffff);
      pair = int'((k >> 25) & 64'h3);
      if (shadow_data.exists(
              key(role_wb, 2 * pair, addr)
          ) && shadow_data.exists(
              key(role_wb, 2 * pair + 1, addr)
          )) begin
        wb_rd_en   <= 1'b1;
        wb_rd_buf  <= BUF_W'(role_wb);
        wb_rd_pair <= 2'(pair);
        wb_rd_addr <= WORD_AW'(addr);
        expect_read(now, 1, key(role_wb, 2 * pair, addr), role_wb);
        expect_read(now, 2, key(role_wb, 2 * pair + 1, addr), role_wb);
        // a block reads the next bank pair as well, at a word written there
        if (block_pct != 0 && chance(block_pct)) begin
          longint unsigned k2;
          int unsigned next_addr;
          int unsigned next_pair;
          next_pair = (pair + 1) % 3;
          k2 = written[role_wb][$urandom%written[role_wb].size()];
          next_addr = int'(k2 & 64'hffffff);
          if (shadow_data.exists(key(role_wb, 2 * next_pair, next_addr)) &&
              shadow_data.exists(key(role_wb, 2 * next_pair + 1, next_addr))) begin
            wb_rd_block     <= 1'b1;
            wb_rd_next_addr <= WORD_AW'(next_addr);
            expect_read(now, 3, key(role_wb, 2 * next_pair, next_addr), role_wb);
            expect_read(now, 4, key(role_wb, 2 * next_pair + 1, next_addr), role_wb);
          end
        end
      end
    end
    shift_pending(now);
  endtask

  task automatic check_cycle();
    read_t r;
    int corrected;
    int doubles;
    bit [NUM_BUFS-1:0] want_double;

    // data and per-buffer double flags, two cycles after the read
    r = pending[1];
    corrected = 0;
    doubles = 0;
    want_double = '0;
    for (int w = 0; w < READ_WORDS; w++) begin
      if (r.valid[w]) begin
        word_t got;
        got = (w == 0) ? cmp_rd_data : wb_rd_data[(w-1)*WORD_W+:WORD_W];
        reads_total++;
        if (got !== r.want[w]) begin
          fail($sformatf(
               "%s word %0d: got %h want %h (outcome %0d)",
               (w == 0) ? "compute" : "write-back",
               w,
               got,
               r.want[w],
               r.result[w]
               ));
        end
        if (r.result[w] == 1) corrected++;
        if (r.result[w] == 2) begin
          doubles++;
          want_double[r.buf_idx[w]] = 1'b1;
        end
        if (shadow_port[r.key[w]] == PORT_SECOND) begin
          if (r.result[w] == 1) second_corrected++;
          if (r.result[w] == 2) second_double++;
        end
      end
    end
    if (ecc_double !== want_double) begin
      fail($sformatf("double flags %b, want %b", ecc_double, want_double));
    end
    corrected_total += corrected;
    double_total += doubles;

    // The event port logs the first uncorrectable word of a cycle in the
    // order compute, then write-back words in group order, one cycle later.
    r = pending[2];
    for (int w = 0; w < READ_WORDS; w++) begin
      if (r.valid[w] && r.result[w] == 2) begin
        logic [ECC_ADDR_W-1:0] want_addr;
        want_addr = {
          2'(r.buf_idx[w]), 3'((r.key[w] >> 24) & 64'hff), 15'(r.key[w] & 64'hffffff)
        };
        addr_checks++;
        if (shadow_port[r.key[w]] == PORT_SECOND) second_addr_checks++;
        if (ecc_event.addr !== want_addr) begin
          fail($sformatf("uncorrectable address %h, want %h (word %0d)", ecc_event.addr,
                         want_addr, w));
        end
        break;
      end
    end
  endtask

  // CLOCK WITH CHECKS
  task automatic clock_and_check();
    @(posedge clk);
    #1;
    check_cycle();
    if (ecc_event.injected !== injected_expected_q) begin
      fail($sformatf("injected %b, want %b", ecc_event.injected, injected_expected_q));
    end
  endtask

  task automatic quiet_inputs();
    fill_wr_en    <= 1'b0;
    fill_wr_block <= 1'b0;
    cmp_rd_en     <= 1'b0;
    cmp_wr_en     <= 1'b0;
    cmp_wr2_en    <= 1'b0;
    wb_rd_en      <= 1'b0;
    wb_rd_block   <= 1'b0;
  endtask

  // PAST-WORD INJECTIONS
  // Each case arms one setting over six write cycles, in which fill blocks
  // cover every bank pair of buffer 0 and the two compute ports every bank of
  // buffer 1. Each word is then read once. The corrected count is given per
  // case: nothing for bits past the word, and the one in-word bit of a mixed
  // pair in the first compute word or, continuous, in all 36 words.
  localparam int unsigned CASE_CYCLES = NUM_BANKS;
  localparam int unsigned FILL_BUF = 0;
  localparam int unsigned COMPUTE_BUF = 1;
  localparam int unsigned NEXT_OFFSET = 8;  // word of the high half of a fill block

  typedef struct {
    bit          continuous;
    bit          two_bits;
    int unsigned bit_a;
    int unsigned bit_b;
    int          corrected;
  } past_case_t;

  localparam int NUM_PAST_CASES = 8;
  past_case_t past_cases[NUM_PAST_CASES] = '{
      '{0, 0, 137, 0, 0},
      '{0, 0, 250, 0, 0},
      '{1, 0, 137, 0, 0},
      '{1, 0, 250, 0, 0},
      '{0, 1, 12, 250, 1},
      '{1, 1, 137, 40, 36},
      '{0, 1, 255, 137, 0},
      '{1, 1, 200, 255, 0}
  };

  function automatic int unsigned compute_bank(int unsigned port, int unsigned j);
    return (port == 0) ? j : (j + NUM_BANKS / 2) % NUM_BANKS;
  endfunction

  task automatic past_word_case(past_case_t setting);
    ecc_inject_t inject;
    flip_t       mask;
    int          corrected_before;
    int          double_before;

    inject = '0;
    inject.armed = 1'b1;
    inject.continuous = setting.continuous;
    inject.two_bits = setting.two_bits;
    inject.bit_a = ECC_BIT_W'(setting.bit_a);
    inject.bit_b = ECC_BIT_W'(setting.bit_b);
    mask = inject_mask(inject);
    corrected_before = corrected_seen;
    double_before = double_seen;

    // writes, a single shot going into the compute word in the lower bank
    for (int unsigned j = 0; j < CASE_CYCLES; j++) begin
      bit    hit;
      beat_t low;
      beat_t high;
      word_t data;
      word_t data2;
      int unsigned pair;
      int unsigned next;

      clock_and_check();
      hit  = setting.continuous || j == 0;
      pair = j % 3;
      next = (pair + 1) % 3;
      low  = {random_word(), random_word()};
      high = {random_word(), random_word()};
      data = random_word();
      data2 = random_word();
      ecc_inject = inject;

      fill_wr_en        <= 1'b1;
      fill_wr_block     <= 1'b1;
      fill_wr_buf       <= BUF_W'(FILL_BUF);
      fill_wr_pair      <= 2'(pair);
      fill_wr_addr      <= WORD_AW'(j);
      fill_wr_next_addr <= WORD_AW'(j + NEXT_OFFSET);
      fill_wr_data      <= {high, low};
      cmp_rd_en         <= 1'b0;
      cmp_wr_en         <= 1'b1;
      cmp_wr_buf        <= BUF_W'(COMPUTE_BUF);
      cmp_wr_bank       <= 3'(compute_bank(0, j));
      cmp_wr_addr       <= WORD_AW'(2 * j);
      cmp_wr_data       <= data;
      cmp_wr2_en        <= 1'b1;
      cmp_wr2_buf       <= BUF_W'(COMPUTE_BUF);
      cmp_wr2_bank      <= 3'(compute_bank(1, j));
      cmp_wr2_addr      <= WORD_AW'(2 * j + 1);
      cmp_wr2_data      <= data2;
      wb_rd_en          <= 1'b0;

      store(COMPUTE_BUF, compute_bank(0, j), 2 * j, data, hit ? mask : '0, PORT_COMPUTE);
      store(COMPUTE_BUF, compute_bank(1, j), 2 * j + 1, data2,
            (hit && setting.continuous) ? mask : '0, PORT_SECOND);
      store(FILL_BUF, 2 * pair, j, low[WORD_W-1:0], (hit && setting.continuous) ? mask : '0);
      store(FILL_BUF, 2 * pair + 1, j, low[2*WORD_W-1:WORD_W],
            (hit && setting.continuous) ? mask : '0);
      store(FILL_BUF, 2 * next, j + NEXT_OFFSET, high[WORD_W-1:0],
            (hit && setting.continuous) ? mask : '0);
      store(FILL_BUF, 2 * next + 1, j + NEXT_OFFSET, high[2*WORD_W-1:WORD_W],
            (hit && setting.continuous) ? mask : '0);
      shift_pending(no_reads());
      injected_expected_q = hit;
    end

    // disarm
    clock_and_check();
    ecc_inject = '0;
    quiet_inputs();
    shift_pending(no_reads());
    injected_expected_q = 1'b0;

    // every compute word, and every fill block by write-back
    for (int unsigned i = 0; i < 2 * CASE_CYCLES; i++) begin
      read_t now;
      int unsigned port;
      int unsigned j;

      clock_and_check();
      quiet_inputs();
      now  = no_reads();
      port = i / CASE_CYCLES;
      j    = i % CASE_CYCLES;
      cmp_rd_en   <= 1'b1;
      cmp_rd_buf  <= BUF_W'(COMPUTE_BUF);
      cmp_rd_bank <= 3'(compute_bank(port, j));
      cmp_rd_addr <= WORD_AW'(2 * j + port);
      expect_read(now, 0, key(COMPUTE_BUF, compute_bank(port, j), 2 * j + port), COMPUTE_BUF);
      if (port == 0) begin
        int unsigned pair;
        int unsigned next;
        pair = j % 3;
        next = (pair + 1) % 3;
        wb_rd_en        <= 1'b1;
        wb_rd_block     <= 1'b1;
        wb_rd_buf       <= BUF_W'(FILL_BUF);
        wb_rd_pair      <= 2'(pair);
        wb_rd_addr      <= WORD_AW'(j);
        wb_rd_next_addr <= WORD_AW'(j + NEXT_OFFSET);
        expect_read(now, 1, key(FILL_BUF, 2 * pair, j), FILL_BUF);
        expect_read(now, 2, key(FILL_BUF, 2 * pair + 1, j), FILL_BUF);
        expect_read(now, 3, key(FILL_BUF, 2 * next, j + NEXT_OFFSET), FILL_BUF);
        expect_read(now, 4, key(FILL_BUF, 2 * next + 1, j + NEXT_OFFSET), FILL_BUF);
      end
      shift_pending(now);
    end

    // drain, then the counts of this case alone
    for (int k = 0; k < 4; k++) begin
      clock_and_check();
      quiet_inputs();
      shift_pending(no_reads());
    end
    $display("bit_a %0d bit_b %0d two_bits %0d continuous %0d: %0d corrected, %0d uncorrectable",
             setting.bit_a, setting.bit_b, setting.two_bits, setting.continuous,
             corrected_seen - corrected_before, double_seen - double_before);
    if (corrected_seen - corrected_before != setting.corrected ||
        double_seen != double_before) begin
      fail($sformatf("bit_a %0d bit_b %0d: %0d corrected and %0d uncorrectable, want %0d and 0",
                     setting.bit_a, setting.bit_b, corrected_seen - corrected_before,
                     double_seen - double_before, setting.corrected));
    end
  endtask

  // EVENT COUNTS
  always @(posedge clk) begin
    if (rst_n && cycle > 10) begin
      corrected_seen += int'(ecc_event.corrected);
      double_seen += int'(ecc_event.uncorrectable);
    end
  end

  // MAIN
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("inject_pct=%d", inject_pct));
    void'($value$plusargs("double_pct=%d", double_pct));
    void'($value$plusargs("block_pct=%d", block_pct));
    void'($value$plusargs("second_pct=%d", second_pct));
    void'($value$plusargs("past_pct=%d", past_pct));
    past_word = $test$plusargs("past_word");
    void'($urandom(seed));

    fill_wr_en = 1'b0;
    fill_wr_block = 1'b0;
    wb_rd_block = 1'b0;
    cmp_rd_en  = 1'b0;
    cmp_wr_en  = 1'b0;
    cmp_wr2_en = 1'b0;
    wb_rd_en   = 1'b0;
    ecc_inject = '0;
    for (int k = 0; k < 3; k++) pending[k] = no_reads();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    if (past_word) begin
      foreach (past_cases[c]) past_word_case(past_cases[c]);
    end

    for (int unsigned c = 0; c < cycles; c++) begin
      clock_and_check();
      begin
        int count_before;
        count_before = injections_expected;
        drive_cycle();
        injected_expected_q = (injections_expected != count_before);
      end
    end

    // drain
    for (int k = 0; k < 3; k++) begin
      @(posedge clk);
      #1;
      check_cycle();
      fill_wr_en <= 1'b0;
      cmp_rd_en  <= 1'b0;
      cmp_wr_en  <= 1'b0;
      cmp_wr2_en <= 1'b0;
      wb_rd_en   <= 1'b0;
      ecc_inject <= '0;
      shift_pending(no_reads());
    end
    repeat (3) @(posedge clk);

    $display("%0d words read, %0d single and %0d double injections", reads_total, single_injected,
             double_injected);
    $display("corrected reads %0d (event port %0d), uncorrectable reads %0d (event port %0d)",
             corrected_total, corrected_seen, double_total, double_seen);
    $display("%0d uncorrectable addresses checked", addr_checks);
    if (corrected_seen != corrected_total) fail("corrected count differs");
    if (double_seen != double_total) fail("uncorrectable count differs");
    if (corrected_total == 0 || double_total == 0) fail("no corrected or no uncorrectable read");
    if (second_pct != 0) begin
      $display("second port: %0d writes, %0d lone and %0d paired single shots, %0d continuous",
               second_writes, second_lone_shots, second_paired_shots, second_continuous);
      $display("second port: %0d corrected and %0d uncorrectable reads, %0d addresses checked",
               second_corrected, second_double, second_addr_checks);
      if (second_lone_shots == 0 || second_paired_shots == 0 || second_continuous == 0) begin
        fail("a second-port injection case was not reached");
      end
      if (second_corrected == 0 || second_double == 0 || second_addr_checks == 0) begin
        fail("no corrected, uncorrectable or logged read of a second-port word");
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
