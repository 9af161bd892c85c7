// APB4 slave, address decode and register file of the control unit.
module sgr_ctrl_apb
  import sgr_pkg::*;
#(
  localparam int unsigned INDEX_W   = (RANGE_W > VCH_W) ? RANGE_W : VCH_W,
  localparam int unsigned NUM_STATS = NUM_WR_CLIENTS + NUM_RD_CLIENTS
) (
  input logic clk_i,
  input logic rst_ni,
  // APB4 SLAVE
  input logic psel_i,
  input logic penable_i,
  input logic pwrite_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [APB_ADDR_W-1:0] paddr_i,  // byte address, bits [1:0] ignored
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [APB_DATA_W-1:0] pwdata_i,
  input logic [3:0] pstrb_i,
  output logic [APB_DATA_W-1:0] prdata_o,
  output logic pready_o,
  output logic pslverr_o,
  // CONFIGURATION
  output logic enable_o,
  output profile_t committed_o,
  output addr_t [1:0] cube_base_o,
  output logic [31:0] cube_size_o,
  output addr_t [1:0] power_base_o,
  output logic [31:0] power_size_o,
  output addr_t ring_base_o,
  output logic [31:0] ring_size_o,
  output logic [31:0] ring_rd_ptr_o,
  // SEQUENCER EVENTS AND STATUS
  input slot_state_e [1:0] slot_state_i,
  input logic idle_i,
  input logic grant_i,
  input logic [FRAME_W-1:0] grant_num_i,
  input logic refuse_i,
  input logic abort_i,
  input logic done_i,
  input logic [FRAME_W-1:0] done_frame_i,
  // UNIT STATUS
  input logic [31:0] ring_wr_ptr_i,
  input logic ring_full_i,
  input logic ingress_busy_i,
  input logic [NUM_RX-1:0][15:0] sat_count_i,
  input logic mem_err_valid_i,
  input logic mem_err_write_i,
  input logic [CLIENT_W-1:0] mem_err_client_i,
  input logic [1:0] mem_err_resp_i,
  input addr_t mem_err_addr_i,
  input logic [31:0] dropped_beats_i,
  input logic [31:0] excess_chirps_i,
  input logic [NUM_STATS-1:0][31:0] mem_stat_beats_i,
  input logic [NUM_STATS-1:0][31:0] mem_stat_bursts_i,
  input logic [NUM_STATS-1:0][31:0] mem_stat_active_i,
  input logic [31:0] repair_bursts_i,
  input logic [31:0] repair_zeroed_i,
  // ERROR, INTERRUPT AND ECC REGISTERS
  input logic [31:0] err_status_i,
  input logic [31:0] err_enable_i,
  input logic [2:0] irq_status_i,
  input logic [2:0] irq_enable_i,
  input logic [31:0] ecc_inject_i,
  input logic [NUM_ECC_MEMS-1:0][31:0] ecc_corrected_i,
  input logic [NUM_ECC_MEMS-1:0][31:0] ecc_uncorrected_i,
  input logic [NUM_ECC_MEMS-1:0][31:0] ecc_err_addr_i,
  // REGISTER WRITE STROBES
  output logic [31:0] wdata_o,
  output logic err_clear_o,
  output logic err_enable_write_o,
  output logic irq_clear_o,
  output logic irq_enable_write_o,
  output logic stat_snapshot_o,
  output logic stat_clear_o,
  output logic ecc_inject_write_o,
  output logic [NUM_ECC_MEMS-1:0] ecc_clear_o,
  // TABLE ACCESS
  output logic table_en_o,
  output logic table_write_o,
  output logic [1:0] table_id_o,
  output logic table_bank_o,
  output logic [INDEX_W-1:0] table_index_o,
  output logic [31:0] table_wdata_o,
  input logic [31:0] table_rdata_i,
  input logic table_locked_i
);

  `include "sgr_assert.svh"

  // REGISTER MAP
  typedef logic [APB_ADDR_W-1:0] apb_addr_t;

  localparam apb_addr_t REG_ID = 16'h000;
  localparam apb_addr_t REG_BUILD = 16'h004;
  localparam apb_addr_t REG_CTRL = 16'h008;
  localparam apb_addr_t REG_STATUS = 16'h00C;
  localparam apb_addr_t REG_IRQ_STATUS = 16'h010;
  localparam apb_addr_t REG_IRQ_ENABLE = 16'h014;
  localparam apb_addr_t REG_ERR_STATUS = 16'h018;
  localparam apb_addr_t REG_FRAME_NUM = 16'h01C;
  localparam apb_addr_t REG_FRAMES_DONE = 16'h020;
  localparam apb_addr_t REG_FRAMES_DROPPED = 16'h024;
  localparam apb_addr_t REG_FRAMES_ABORTED = 16'h028;
  localparam apb_addr_t REG_LAST_DONE = 16'h02C;
  localparam apb_addr_t REG_RING_WR_PTR = 16'h030;
  localparam apb_addr_t REG_RING_RD_PTR = 16'h034;
  localparam apb_addr_t REG_AXI_ERR_COUNT = 16'h038;
  localparam apb_addr_t REG_AXI_ERR_INFO = 16'h03C;
  localparam apb_addr_t REG_AXI_ERR_ADDR_LO = 16'h040;
  localparam apb_addr_t REG_AXI_ERR_ADDR_HI = 16'h044;
  localparam apb_addr_t REG_DROPPED_BEATS = 16'h048;
  localparam apb_addr_t REG_EXCESS_CHIRPS = 16'h04C;
  localparam apb_addr_t REG_CUBE0_BASE_LO = 16'h050;
  localparam apb_addr_t REG_CUBE0_BASE_HI = 16'h054;
  localparam apb_addr_t REG_CUBE1_BASE_LO = 16'h058;
  localparam apb_addr_t REG_CUBE1_BASE_HI = 16'h05C;
  localparam apb_addr_t REG_CUBE_SIZE = 16'h060;
  localparam apb_addr_t REG_POWER0_BASE_LO = 16'h064;
  localparam apb_addr_t REG_POWER0_BASE_HI = 16'h068;
  localparam apb_addr_t REG_POWER1_BASE_LO = 16'h06C;
  localparam apb_addr_t REG_POWER1_BASE_HI = 16'h070;
  localparam apb_addr_t REG_POWER_SIZE = 16'h074;
  localparam apb_addr_t REG_RING_BASE_LO = 16'h078;
  localparam apb_addr_t REG_RING_BASE_HI = 16'h07C;
  localparam apb_addr_t REG_RING_SIZE = 16'h080;
  localparam apb_addr_t REG_MEM_STAT_CTRL = 16'h084;
  localparam apb_addr_t REG_REPAIR_BURSTS = 16'h088;
  localparam apb_addr_t REG_REPAIR_ZEROED = 16'h08C;
  localparam apb_addr_t REG_ERR_ENABLE = 16'h090;
  localparam apb_addr_t REG_ECC_INJECT = 16'h094;
  localparam apb_addr_t REG_ECC_CLEAR = 16'h098;

  localparam int unsigned PROFILE_WORDS = 16;
  localparam logic [9:0] STAGING_BLOCK = 10'h004;  // 0x100 in 64-byte blocks
  localparam logic [9:0] COMMITTED_BLOCK = 10'h006;  // 0x180
  localparam logic [7:0] MEM_STAT_PAGE = 8'h02;  // 0x200
  localparam logic [7:0] ADC_SAT_PAGE = 8'h03;  // 0x300
  localparam logic [3:0] ECC_FIRST = 4'hA;  // memory m at 0x0A0 + 16 * m

  localparam logic [15:0] ID_BLOCK = 16'h5352;  // SR
  localparam logic [7:0] RELEASE_MAJOR = 8'd1;
  localparam logic [7:0] RELEASE_MINOR = 8'd2;
  localparam logic [31:0] ID_VALUE = {ID_BLOCK, RELEASE_MAJOR, RELEASE_MINOR};
  localparam logic [31:0] BUILD_VALUE = {
    4'd0, 4'(NUM_TX), 4'd0, 4'($clog2(LIST_DEPTH)), 4'd0, 4'($clog2(RANGE_MAX)), 3'd0, 5'(NUM_RX)
  };

  // PROFILE LAYOUT
  function automatic logic [31:0] profile_word(profile_t prof, logic [3:0] index);
    logic [31:0] word;
    word = '0;
    unique case (index)
      4'd0: begin
        word[3:0] = prof.n_log2;
        word[7:4] = prof.l_log2;
        word[8]   = prof.compress;
      end
      4'd1:    word[9:0] = prof.range_scale;
      4'd2:    word[7:0] = prof.doppler_scale;
      4'd3: begin
        word[5:0]   = prof.az_scale;
        word[11:8]  = prof.el_scale;
        word[20:16] = prof.peak_ratio_shift;
      end
      4'd4:    word[4:0] = prof.power_shift;
      4'd5: begin
        word[0]     = prof.cfar_doppler_en;
        word[1]     = prof.cfar_range_en;
        word[2]     = prof.cfar_peak_en;
        word[5:4]   = prof.cfar_mode;
        word[10:8]  = prof.cfar_gd;
        word[20:16] = prof.cfar_td;
        word[26:24] = prof.cfar_gr;
      end
      4'd6: begin
        word[4:0]  = prof.cfar_tr;
        word[13:8] = prof.cfar_os_k;
      end
      4'd7: begin
        word[15:0]  = prof.cfar_alpha_d;
        word[31:16] = prof.cfar_alpha_r;
      end
      4'd8: begin
        word[0] = prof.rwin_bank;
        word[1] = prof.dwin_bank;
        word[2] = prof.cal_bank;
        word[3] = prof.map_bank;
      end
      4'd9: begin
        word[0]     = prof.repair_en;
        word[15:8]  = prof.repair_thresh;
        word[21:16] = prof.repair_taper;
      end
      4'd10:   word[9:0] = prof.repair_max_burst;
      4'd11: begin
        word[0]     = prof.tdm_en;
        word[31:16] = prof.tdm_step;
      end
      4'd12:   word[15:0] = prof.chirp_timeout;
      4'd13: begin
        word[0]     = prof.mimo;
        word[6:4]   = prof.ddm_bands;
        word[12:8]  = prof.ddm_ambig_shift;
        word[27:16] = prof.tx_enable;
      end
      4'd14:   word = prof.tx_band[7:0];
      4'd15:   word[15:0] = prof.tx_band[11:8];
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic profile_t profile_write(profile_t prof, logic [3:0] index, logic [31:0] word);
    profile_t next;
    next = prof;
    unique case (index)
      4'd0: begin
        next.n_log2   = word[3:0];
        next.l_log2   = word[7:4];
        next.compress = word[8];
      end
      4'd1:    next.range_scale = word[9:0];
      4'd2:    next.doppler_scale = word[7:0];
      4'd3: begin
        next.az_scale         = word[5:0];
        next.el_scale         = word[11:8];
        next.peak_ratio_shift = word[20:16];
      end
      4'd4:    next.power_shift = word[4:0];
      4'd5: begin
        next.cfar_doppler_en = word[0];
        next.cfar_range_en   = word[1];
        next.cfar_peak_en    = word[2];
        next.cfar_mode       = cfar_mode_e'(word[5:4]);
        next.cfar_gd         = word[10:8];
        next.cfar_td         = word[20:16];
        next.cfar_gr         = word[26:24];
      end
      4'd6: begin
        next.cfar_tr   = word[4:0];
        next.cfar_os_k = word[13:8];
      end
      4'd7: begin
        next.cfar_alpha_d = word[15:0];
        next.cfar_alpha_r = word[31:16];
      end
      4'd8: begin
        next.rwin_bank = word[0];
        next.dwin_bank = word[1];
        next.cal_bank  = word[2];
        next.map_bank  = word[3];
      end
      4'd9: begin
        next.repair_en     = word[0];
        next.repair_thresh = word[15:8];
        next.repair_taper  = word[21:16];
      end
      4'd10:   next.repair_max_burst = word[9:0];
      4'd11: begin
        next.tdm_en   = word[0];
        next.tdm_step = word[31:16];
      end
      4'd12:   next.chirp_timeout = word[15:0];
      4'd13: begin
        next.mimo            = mimo_e'(word[0]);
        next.ddm_bands       = word[6:4];
        next.ddm_ambig_shift = word[12:8];
        next.tx_enable       = word[27:16];
      end
      4'd14:   next.tx_band[7:0] = word;
      4'd15:   next.tx_band[11:8] = word[15:0];
      default: next = prof;
    endcase
    return next;
  endfunction

  // REGISTERS
  logic                      enable_q;
  profile_t                  staging_q;
  profile_t                  committed_q;
  addr_words_t [        1:0] cube_base_q;
  logic        [       31:0] cube_size_q;
  addr_words_t [        1:0] power_base_q;
  logic        [       31:0] power_size_q;
  addr_words_t               ring_base_q;
  logic        [       31:0] ring_size_q;
  logic        [       31:0] ring_rd_ptr_q;
  logic        [FRAME_W-1:0] frame_num_q;
  logic        [       31:0] frames_done_q;
  logic        [       31:0] frames_dropped_q;
  logic        [       31:0] frames_aborted_q;
  logic        [FRAME_W-1:0] last_done_q;
  logic        [       31:0] axi_err_count_q;
  logic        [        5:0] axi_err_info_q;  // write, client, response
  addr_words_t               axi_err_addr_q;

  // ADDRESS DECODE
  typedef struct packed {
    apb_addr_t          addr;
    logic               mapped;
    logic               writable;
    logic               idle_only;
    logic               is_table;
    logic [1:0]         table_id;
    logic               bank;
    logic [INDEX_W-1:0] index;
  } decode_t;

  apb_addr_t        addr;
  decode_t          decode;
  logic      [31:0] read_data;

  logic      [ 3:0] ecc_mem;

  assign addr    = {paddr_i[APB_ADDR_W-1:2], 2'b00};
  assign ecc_mem = addr[7:4] - ECC_FIRST;

  always_comb begin
    decode      = '0;
    decode.addr = addr;
    read_data   = '0;

    // Tables from 0x4000 to 0x77FF
    if (addr[15:14] == 2'b01) begin
      decode.is_table = 1'b1;
      decode.writable = 1'b1;
      if (!addr[13]) begin
        decode.table_id = 2'd0;
        decode.bank     = addr[12];
        decode.index    = INDEX_W'(addr[11:2]);
        decode.mapped   = 32'(addr[11:2]) < RANGE_MAX;
      end else begin
        decode.table_id = addr[12:11] + 2'd1;
        decode.bank     = addr[10];
        decode.index    = INDEX_W'(addr[9:2]);
        unique case (addr[12:11])
          2'b00:   decode.mapped = 32'(addr[9:2]) < LOOPS_MAX;
          2'b01:   decode.mapped = 32'(addr[9:2]) < NUM_VCH;
          2'b10:   decode.mapped = 32'(addr[9:2]) < NUM_VCH;
          default: decode.mapped = 1'b0;
        endcase
      end
    end else begin
      decode.mapped = 1'b1;
      unique case (addr)
        REG_ID:              read_data = ID_VALUE;
        REG_BUILD:           read_data = BUILD_VALUE;
        REG_CTRL: begin
          read_data[0]    = enable_q;
          decode.writable = 1'b1;
        end
        REG_STATUS: begin
          read_data[0]   = idle_i;
          read_data[2:1] = slot_state_i[0];
          read_data[4:3] = slot_state_i[1];
          read_data[5]   = ring_full_i;
          read_data[6]   = ingress_busy_i;
        end
        REG_IRQ_STATUS: begin
          read_data[2:0]  = irq_status_i;
          decode.writable = 1'b1;
        end
        REG_IRQ_ENABLE: begin
          read_data[2:0]  = irq_enable_i;
          decode.writable = 1'b1;
        end
        REG_ERR_STATUS: begin
          read_data       = err_status_i;
          decode.writable = 1'b1;
        end
        REG_FRAME_NUM:       read_data = 32'(frame_num_q);
        REG_FRAMES_DONE:     read_data = frames_done_q;
        REG_FRAMES_DROPPED:  read_data = frames_dropped_q;
        REG_FRAMES_ABORTED:  read_data = frames_aborted_q;
        REG_LAST_DONE:       read_data = 32'(last_done_q);
        REG_RING_WR_PTR:     read_data = ring_wr_ptr_i;
        REG_RING_RD_PTR: begin
          read_data       = ring_rd_ptr_q;
          decode.writable = 1'b1;
        end
        REG_AXI_ERR_COUNT:   read_data = axi_err_count_q;
        REG_AXI_ERR_INFO:    read_data = 32'(axi_err_info_q);
        REG_AXI_ERR_ADDR_LO: read_data = axi_err_addr_q.lo;
        REG_AXI_ERR_ADDR_HI: read_data = 32'(axi_err_addr_q.hi);
        REG_DROPPED_BEATS:   read_data = dropped_beats_i;
        REG_EXCESS_CHIRPS:   read_data = excess_chirps_i;
        REG_CUBE0_BASE_LO:   read_data = cube_base_q[0].lo;
        REG_CUBE0_BASE_HI:   read_data = 32'(cube_base_q[0].hi);
        REG_CUBE1_BASE_LO:   read_data = cube_base_q[1].lo;
        REG_CUBE1_BASE_HI:   read_data = 32'(cube_base_q[1].hi);
        REG_CUBE_SIZE:       read_data = cube_size_q;
        REG_POWER0_BASE_LO:  read_data = power_base_q[0].lo;
        REG_POWER0_BASE_HI:  read_data = 32'(power_base_q[0].hi);
        REG_POWER1_BASE_LO:  read_data = power_base_q[1].lo;
        REG_POWER1_BASE_HI:  read_data = 32'(power_base_q[1].hi);
        REG_POWER_SIZE:      read_data = power_size_q;
        REG_RING_BASE_LO:    read_data = ring_base_q.lo;
        REG_RING_BASE_HI:    read_data = 32'(ring_base_q.hi);
        REG_RING_SIZE:       read_data = ring_size_q;
        REG_MEM_STAT_CTRL:   decode.writable = 1'b1;
        REG_REPAIR_BURSTS:   read_data = repair_bursts_i;
        REG_REPAIR_ZEROED:   read_data = repair_zeroed_i;
        REG_ERR_ENABLE: begin
          read_data       = err_enable_i;
          decode.writable = 1'b1;
        end
        REG_ECC_INJECT: begin
          read_data       = ecc_inject_i;
          decode.writable = 1'b1;
        end
        REG_ECC_CLEAR:       decode.writable = 1'b1;
        default: begin
          if ((addr[15:6] == STAGING_BLOCK) && (32'(addr[5:2]) < PROFILE_WORDS)) begin
            read_data       = profile_word(staging_q, addr[5:2]);
            decode.writable = 1'b1;
          end else if ((addr[15:6] == COMMITTED_BLOCK) && (32'(addr[5:2]) < PROFILE_WORDS)) begin
            read_data = profile_word(committed_q, addr[5:2]);
          end else if ((addr[15:8] == MEM_STAT_PAGE) && (32'(addr[7:4]) < NUM_STATS)
                       && (addr[3:2] != 2'd3)) begin
            unique case (addr[3:2])
              2'd0:    read_data = mem_stat_beats_i[addr[7:4]];
              2'd1:    read_data = mem_stat_bursts_i[addr[7:4]];
              default: read_data = mem_stat_active_i[addr[7:4]];
            endcase
          end else if ((addr[15:8] == ADC_SAT_PAGE) && (32'(addr[7:2]) < NUM_RX)) begin
            read_data = 32'(sat_count_i[addr[7:2]]);
          end else if ((addr[15:8] == 8'h00) && (addr[7:4] >= ECC_FIRST)
                       && (32'(ecc_mem) < NUM_ECC_MEMS) && (addr[3:2] != 2'd3)) begin
            unique case (addr[3:2])
              2'd0:    read_data = ecc_corrected_i[ecc_mem];
              2'd1:    read_data = ecc_uncorrected_i[ecc_mem];
              default: read_data = ecc_err_addr_i[ecc_mem];
            endcase
          end else begin
            decode.mapped = 1'b0;
          end
        end
      endcase

      // Region registers accept writes only while halted and idle
      if ((addr >= REG_CUBE0_BASE_LO) && (addr <= REG_RING_SIZE)) begin
        decode.writable  = 1'b1;
        decode.idle_only = 1'b1;
      end
    end
  end

  // APB STATE
  // The address is decoded and the read data captured in the setup cycle,
  // so a normal access completes in its first access cycle. A transfer whose
  // setup cycle fell into reset gets one wait state instead.
  typedef enum logic [1:0] {
    APB_IDLE,
    APB_ACCESS,
    APB_TABLE_READ
  } apb_state_e;

  apb_state_e        state_q;
  apb_state_e        state_d;
  decode_t           decode_q;
  logic       [31:0] rdata_q;
  logic              table_err_q;
  logic              ready;
  logic              refused;
  logic              table_read;
  logic              table_read_issue;
  logic              write_en;
  logic              reg_write;
  logic              idle_write_ok;

  assign idle_write_ok = !enable_q && idle_i;

  assign refused = !decode_q.mapped
                || (pwrite_i && ((pstrb_i != 4'hF) || !decode_q.writable
                                 || (decode_q.idle_only && !idle_write_ok)
                                 || (decode_q.is_table && table_locked_i)));

  always_comb begin
    state_d          = state_q;
    ready            = 1'b0;
    table_read       = 1'b0;
    table_read_issue = 1'b0;
    write_en         = 1'b0;
    unique case (state_q)
      APB_IDLE: begin
        if (psel_i) begin
          state_d = APB_ACCESS;
        end
      end
      APB_ACCESS: begin
        if (!psel_i) begin
          state_d = APB_IDLE;
        end else if (penable_i) begin
          if (decode_q.is_table && !pwrite_i) begin
            table_read       = 1'b1;
            table_read_issue = decode_q.mapped && !table_locked_i;
            state_d          = APB_TABLE_READ;
          end else begin
            ready    = 1'b1;
            write_en = pwrite_i && !refused;
            state_d  = APB_IDLE;
          end
        end
      end
      APB_TABLE_READ: begin
        ready   = 1'b1;
        state_d = APB_IDLE;
      end
      default: begin
        state_d = APB_IDLE;
      end
    endcase
  end

  assign reg_write = write_en && !decode_q.is_table;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= APB_IDLE;
      decode_q    <= '0;
      rdata_q     <= '0;
      table_err_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (state_q == APB_IDLE) begin
        decode_q <= decode;
        rdata_q  <= read_data;
      end
      if (table_read) begin
        table_err_q <= !table_read_issue;
      end
    end
  end

  assign pready_o  = ready && psel_i && penable_i;
  assign pslverr_o = pready_o && ((state_q == APB_TABLE_READ) ? table_err_q : refused);
  assign prdata_o  = (state_q == APB_TABLE_READ) ? (table_err_q ? '0 : table_rdata_i) : rdata_q;

  // TABLE PORT
  assign table_en_o    = table_read_issue || (write_en && decode_q.is_table);
  assign table_write_o = write_en;
  assign table_id_o    = decode_q.table_id;
  assign table_bank_o  = decode_q.bank;
  assign table_index_o = decode_q.index;
  assign table_wdata_o = pwdata_i;

  // WRITE STROBES
  function automatic logic written(logic strobe, apb_addr_t at, apb_addr_t reg_addr);
    return strobe && (at == reg_addr);
  endfunction

  logic staging_write;
  logic commit;

  assign staging_write = reg_write && (decode_q.addr[15:6] == STAGING_BLOCK);
  assign commit = written(reg_write, decode_q.addr, REG_CTRL) && pwdata_i[1];

  // STROBES TO THE STATUS BLOCKS
  assign wdata_o = pwdata_i;
  assign err_clear_o = written(reg_write, decode_q.addr, REG_ERR_STATUS);
  assign err_enable_write_o = written(reg_write, decode_q.addr, REG_ERR_ENABLE);
  assign irq_clear_o = written(reg_write, decode_q.addr, REG_IRQ_STATUS);
  assign irq_enable_write_o = written(reg_write, decode_q.addr, REG_IRQ_ENABLE);
  assign stat_snapshot_o = written(reg_write, decode_q.addr, REG_MEM_STAT_CTRL) && pwdata_i[0];
  assign stat_clear_o = written(reg_write, decode_q.addr, REG_MEM_STAT_CTRL) && pwdata_i[1];
  assign ecc_inject_write_o = written(reg_write, decode_q.addr, REG_ECC_INJECT);
  assign ecc_clear_o = written(
      reg_write, decode_q.addr, REG_ECC_CLEAR
  ) ? pwdata_i[NUM_ECC_MEMS-1:0] : '0;

  // REGISTER UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q         <= 1'b0;
      staging_q        <= '0;
      committed_q      <= '0;
      cube_base_q      <= '0;
      cube_size_q      <= '0;
      power_base_q     <= '0;
      power_size_q     <= '0;
      ring_base_q      <= '0;
      ring_size_q      <= '0;
      ring_rd_ptr_q    <= '0;
      frame_num_q      <= '0;
      frames_done_q    <= '0;
      frames_dropped_q <= '0;
      frames_aborted_q <= '0;
      last_done_q      <= '0;
      axi_err_count_q  <= '0;
      axi_err_info_q   <= '0;
      axi_err_addr_q   <= '0;
    end else begin
      // Software writes
      if (written(reg_write, decode_q.addr, REG_CTRL)) begin
        enable_q <= pwdata_i[0];
      end
      if (commit) begin
        committed_q <= staging_q;
      end
      if (staging_write) begin
        staging_q <= profile_write(staging_q, decode_q.addr[5:2], pwdata_i);
      end
      if (written(reg_write, decode_q.addr, REG_RING_RD_PTR)) begin
        ring_rd_ptr_q <= pwdata_i;
      end
      if (written(reg_write, decode_q.addr, REG_CUBE0_BASE_LO)) begin
        cube_base_q[0].lo <= pwdata_i;
      end
      if (written(reg_write, decode_q.addr, REG_CUBE0_BASE_HI)) begin
        cube_base_q[0].hi <= ADDR_HI_W'(pwdata_i);
      end
      if (written(reg_write, decode_q.addr, REG_CUBE1_BASE_LO)) begin
        cube_base_q[1].lo <= pwdata_i;
      end
      if (written(reg_write, decode_q.addr, REG_CUBE1_BASE_HI)) begin
        cube_base_q[1].hi <= ADDR_HI_W'(pwdata_i);
      end
      if (written(reg_write, decode_q.addr, REG_CUBE_SIZE)) begin
        cube_size_q <= pwdata_i;
      end
      if (written(reg_write, decode_q.addr, REG_POWER0_BASE_LO)) begin
        power_base_q[0].lo <= pwdata_i;
      end
      if (written(reg_write, decode_q.addr, REG_POWER0_BASE_HI)) begin
        power_base_q[0].hi <= ADDR_HI_W'(pwdata_i);
      end
      if (written(reg_write, decode_q.addr, REG_POWER1_BASE_LO)) begin
        power_base_q[1].lo <= pwdata_i;
      end
      if (written(reg_write, decode_q.addr, REG_POWER1_BASE_HI)) begin
        power_base_q[1].hi <= ADDR_HI_W'(pwdata_i);
      end
      if (written(reg_write, decode_q.addr, REG_POWER_SIZE)) begin
        power_size_q <= pwdata_i;
      end
      if (written(reg_write, decode_q.addr, REG_RING_BASE_LO)) begin
        ring_base_q.lo <= pwdata_i;
      end
      if (written(reg_write, decode_q.addr, REG_RING_BASE_HI)) begin
        ring_base_q.hi <= ADDR_HI_W'(pwdata_i);
      end
      if (written(reg_write, decode_q.addr, REG_RING_SIZE)) begin
        ring_size_q <= pwdata_i;
      end

      // Frame counters
      if (grant_i) begin
        frame_num_q <= grant_num_i;
      end
      if (refuse_i) begin
        frames_dropped_q <= frames_dropped_q + 1'b1;
      end
      if (abort_i) begin
        frames_aborted_q <= frames_aborted_q + 1'b1;
      end
      if (done_i) begin
        frames_done_q <= frames_done_q + 1'b1;
        last_done_q   <= done_frame_i;
      end

      // Memory port error log
      if (mem_err_valid_i) begin
        axi_err_count_q <= axi_err_count_q + 1'b1;
        axi_err_info_q  <= {mem_err_write_i, mem_err_client_i, mem_err_resp_i};
        axi_err_addr_q  <= mem_err_addr_i;
      end
    end
  end

  // OUTPUTS
  assign enable_o      = enable_q;
  assign committed_o   = committed_q;
  assign cube_base_o   = cube_base_q;
  assign cube_size_o   = cube_size_q;
  assign power_base_o  = power_base_q;
  assign power_size_o  = power_size_q;
  assign ring_base_o   = ring_base_q;
  assign ring_size_o   = ring_size_q;
  assign ring_rd_ptr_o = ring_rd_ptr_q;

  // ASSERTIONS
  `SGR_ASSERT(ready_in_access, pready_o |-> psel_i && penable_i)
  `SGR_ASSERT(error_with_ready, pslverr_o |-> pready_o)
  `SGR_ASSERT(table_read_one_wait, table_read |=> (state_q == APB_TABLE_READ))
  `SGR_ASSERT(no_table_access_when_locked, table_en_o |-> !table_locked_i)
  `SGR_ASSERT(region_write_only_idle, reg_write && decode_q.idle_only |-> !enable_q && idle_i)
  `SGR_ASSERT(write_full_strobe, write_en |-> (pstrb_i == 4'hF))
  `SGR_ASSERT(setup_stable, (state_q == APB_ACCESS) && psel_i |-> (addr == decode_q.addr))
  `SGR_ASSERT_KNOWN(pready_known, pready_o)

  `SGR_COVER(table_read_refused, table_read && !table_read_issue)

endmodule
