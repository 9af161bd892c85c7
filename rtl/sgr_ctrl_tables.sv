// Range window, Doppler window, calibration and channel map tables.
module sgr_ctrl_tables
  import sgr_pkg::*;
#(
  localparam int unsigned INDEX_W = (RANGE_W > VCH_W) ? RANGE_W : VCH_W
) (
  input logic clk_i,
  input logic rst_ni,
  input slot_state_e [1:0] slot_state_i,
  input frame_ctx_t [1:0] ctx_i,
  input logic request_next_i,  // frame request in the next cycle
  input logic grant_ready_next_i,  // that request would be granted
  input profile_t next_prof_i,
  input logic grant_i,
  input profile_t grant_prof_i,
  // APB PORT
  input logic apb_en_i,
  input logic apb_write_i,
  input logic [1:0] apb_table_i,  // 0 range window, 1 Doppler window, 2 calibration, 3 map
  input logic apb_bank_i,
  input logic [INDEX_W-1:0] apb_index_i,
  input logic [31:0] apb_wdata_i,
  output logic [31:0] apb_rdata_o,
  output logic apb_locked_o,
  // UNIT READ PORTS
  input logic rwin_rd_en_i,
  input logic rwin_bank_i,
  input logic [RANGE_W-1:0] rwin_addr_i,
  output logic [15:0] rwin_data_o,
  input logic dwin_rd_en_i,
  input logic dwin_bank_i,
  input logic [LOOP_W-1:0] dwin_addr_i,
  output logic [15:0] dwin_data_o,
  input logic cal_rd_en_i,
  input logic cal_bank_i,
  input logic [VCH_W-1:0] cal_addr_i,
  output cplx_t cal_data_o,
  input logic map_rd_en_i,
  input logic map_bank_i,
  input logic [VCH_W-1:0] map_addr_i,
  output logic [15:0] map_data_o
);

  `include "sgr_assert.svh"

  localparam int unsigned NUM_TABLES = 4;
  localparam int unsigned TABLE_RWIN = 0;
  localparam int unsigned TABLE_DWIN = 1;
  localparam int unsigned TABLE_CAL = 2;
  localparam int unsigned TABLE_MAP = 3;
  localparam logic [15:0] MAP_FIELDS = 16'h8F3F;  // valid, row, column

  // BANKS IN USE
  // Only the bank fields take part.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [NUM_TABLES-1:0][1:0] banks_of(profile_t prof);
    logic [NUM_TABLES-1:0][1:0] banks;
    banks                             = '0;
    banks[TABLE_RWIN][prof.rwin_bank] = 1'b1;
    banks[TABLE_DWIN][prof.dwin_bank] = 1'b1;
    banks[TABLE_CAL][prof.cal_bank]   = 1'b1;
    banks[TABLE_MAP][prof.map_bank]   = 1'b1;
    return banks;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [NUM_TABLES-1:0][1:0] busy;
  logic [NUM_TABLES-1:0][1:0] locked;

  always_comb begin
    busy = '0;
    for (int s = 0; s < 2; s++) begin
      if (slot_state_i[s] != SLOT_FREE) begin
        busy = busy | banks_of(ctx_i[s].prof);
      end
    end
  end

  // A frame locks its banks for APB from the cycle after its beat, two
  // cycles before its slot leaves FREE. The unit ports keep following the
  // slot states, because no unit reads for a frame before that. The early
  // request comes from ingress late in the cycle, so it enters last.
  logic [NUM_TABLES-1:0][1:0] early;

  always_comb begin
    locked = busy;
    if (grant_i) begin
      locked = locked | banks_of(grant_prof_i);
    end
  end

  assign early = grant_ready_next_i ? banks_of(next_prof_i) : '0;
  assign apb_locked_o = locked[apb_table_i][apb_bank_i]
                     || (request_next_i && early[apb_table_i][apb_bank_i]);

  // APB SELECT
  logic [NUM_TABLES-1:0] apb_en;
  logic [           1:0] apb_table_q;

  for (genvar t = 0; t < NUM_TABLES; t++) begin : g_apb_en
    assign apb_en[t] = apb_en_i && (apb_table_i == t[1:0]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_table_q <= '0;
    end else if (apb_en_i && !apb_write_i) begin
      apb_table_q <= apb_table_i;
    end
  end

  // TABLES
  logic [15:0] rwin_apb_rdata;
  logic [15:0] dwin_apb_rdata;
  logic [31:0] cal_apb_rdata;
  logic [15:0] map_apb_rdata;

  sgr_ctrl_table #(
    .WIDTH(16),
    .DEPTH(RANGE_MAX)
  ) u_rwin (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .busy_i      (busy[TABLE_RWIN]),
    .unit_rd_en_i(rwin_rd_en_i),
    .unit_bank_i (rwin_bank_i),
    .unit_addr_i (rwin_addr_i),
    .unit_data_o (rwin_data_o),
    .apb_en_i    (apb_en[TABLE_RWIN]),
    .apb_write_i (apb_write_i),
    .apb_bank_i  (apb_bank_i),
    .apb_addr_i  (RANGE_W'(apb_index_i)),
    .apb_wdata_i (apb_wdata_i[15:0]),
    .apb_rdata_o (rwin_apb_rdata)
  );

  sgr_ctrl_table #(
    .WIDTH(16),
    .DEPTH(LOOPS_MAX)
  ) u_dwin (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .busy_i      (busy[TABLE_DWIN]),
    .unit_rd_en_i(dwin_rd_en_i),
    .unit_bank_i (dwin_bank_i),
    .unit_addr_i (dwin_addr_i),
    .unit_data_o (dwin_data_o),
    .apb_en_i    (apb_en[TABLE_DWIN]),
    .apb_write_i (apb_write_i),
    .apb_bank_i  (apb_bank_i),
    .apb_addr_i  (LOOP_W'(apb_index_i)),
    .apb_wdata_i (apb_wdata_i[15:0]),
    .apb_rdata_o (dwin_apb_rdata)
  );

  sgr_ctrl_table #(
    .WIDTH(32),
    .DEPTH(NUM_VCH)
  ) u_cal (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .busy_i      (busy[TABLE_CAL]),
    .unit_rd_en_i(cal_rd_en_i),
    .unit_bank_i (cal_bank_i),
    .unit_addr_i (cal_addr_i),
    .unit_data_o (cal_data_o),
    .apb_en_i    (apb_en[TABLE_CAL]),
    .apb_write_i (apb_write_i),
    .apb_bank_i  (apb_bank_i),
    .apb_addr_i  (VCH_W'(apb_index_i)),
    .apb_wdata_i (apb_wdata_i),
    .apb_rdata_o (cal_apb_rdata)
  );

  sgr_ctrl_table #(
    .WIDTH(16),
    .DEPTH(NUM_VCH)
  ) u_map (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .busy_i      (busy[TABLE_MAP]),
    .unit_rd_en_i(map_rd_en_i),
    .unit_bank_i (map_bank_i),
    .unit_addr_i (map_addr_i),
    .unit_data_o (map_data_o),
    .apb_en_i    (apb_en[TABLE_MAP]),
    .apb_write_i (apb_write_i),
    .apb_bank_i  (apb_bank_i),
    .apb_addr_i  (VCH_W'(apb_index_i)),
    .apb_wdata_i (apb_wdata_i[15:0] & MAP_FIELDS),
    .apb_rdata_o (map_apb_rdata)
  );

  always_comb begin
    unique case (apb_table_q)
      2'(TABLE_RWIN): apb_rdata_o = 32'(rwin_apb_rdata);
      2'(TABLE_DWIN): apb_rdata_o = 32'(dwin_apb_rdata);
      2'(TABLE_CAL):  apb_rdata_o = cal_apb_rdata;
      default:        apb_rdata_o = 32'(map_apb_rdata);
    endcase
  end

  // ASSERTIONS
  `SGR_ASSERT(apb_never_on_busy_bank, apb_en_i |-> !apb_locked_o)

endmodule
