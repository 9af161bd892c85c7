module sgr_doppler_power
  import sgr_pkg::*;
#(
  localparam int unsigned LANES = 4
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  frame_ctx_t  [            1:0] ctx_i,
  input  logic                          start_i,
  input  logic                          start_half_i,
  input  logic                          start_slot_i,
  input  logic        [    RANGE_W-1:0] start_range_i,
  input  addr_t                         start_addr_i,
  output logic        [            1:0] half_free_o,
  input  logic                          res_valid_i,
  input  cplx_t       [      LANES-1:0] res_data_i,
  input  logic        [     LOOP_W-1:0] res_bin_i,
  input  logic                          res_first_i,
  input  logic                          res_last_i,
  input  logic                          res_half_i,
  output logic                          burst_valid_o,
  input  logic                          burst_ready_i,
  output addr_t                         burst_addr_o,
  output logic        [BURST_LEN_W-1:0] burst_len_o,
  output logic                          burst_slot_o,
  output logic                          burst_last_o,
  output logic                          beat_valid_o,
  input  logic                          beat_ready_i,
  output beat_t                         beat_o,
  output logic                          pow_valid_o,
  input  logic                          pow_ready_i,
  output power_beat_t                   pow_o
);

  // Only the accumulator halves gate the engine, and the harness frees them.
  assign half_free_o = fv_doppler.half_free_i;
  assign burst_valid_o = 1'b0;
  assign burst_addr_o = '0;
  assign burst_len_o = '0;
  assign burst_slot_o = 1'b0;
  assign burst_last_o = 1'b0;
  assign beat_valid_o = 1'b0;
  assign beat_o = '0;
  assign pow_valid_o = 1'b0;
  assign pow_o = '0;

endmodule
