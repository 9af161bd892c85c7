// DC removal, interference repair and range window.
module sgr_repair
  import sgr_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,
  input  frame_ctx_t [1:0]    ctx_i,
  // INPUT
  input  logic                in_valid_i,
  output logic                in_ready_o,
  input  pair_beat_t          in_i,
  // OUTPUT
  output logic                out_valid_o,
  input  logic                out_ready_i,
  output lane_beat_t          out_o,
  // RANGE WINDOW TABLE
  output logic                rwin_rd_en_o,
  output logic                rwin_bank_o,
  output logic [RANGE_W-1:0]  rwin_addr_o,
  input  logic [15:0]         rwin_data_i
);

  assign in_ready_o = '0;
  assign out_valid_o = '0;
  assign out_o = '0;
  assign rwin_rd_en_o = '0;
  assign rwin_bank_o = '0;
  assign rwin_addr_o = '0;

endmodule
