// Point-cloud writer with frame headers in the DRAM ring.
module sgr_pcloud
  import sgr_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  frame_ctx_t [1:0]        ctx_i,
  input  err_flags_t [1:0]        slot_err_i,
  input  logic [1:0][31:0]        slot_sat_i,
  input  logic [1:0]              dop_done_i,
  // RING
  input  addr_t                   ring_base_i,
  input  logic [31:0]             ring_size_i,
  input  logic [31:0]             ring_rd_ptr_i,
  output logic [31:0]             ring_wr_ptr_o,
  output logic                    ring_full_o,
  // RECORDS
  input  logic                    rec_valid_i,
  output logic                    rec_ready_o,
  input  rec_beat_t               rec_i,
  // MEMORY PORT WRITE CLIENT
  output logic                    wr_req_valid_o,
  input  logic                    wr_req_ready_i,
  output wr_req_t                 wr_req_o,
  output beat_t                   wr_data_o,
  output strb_t                   wr_strb_o,
  input  logic                    wr_data_pop_i,
  input  logic                    wr_done_i,
  input  logic                    wr_err_i,
  // HEADER WRITTEN
  output logic                    hdr_done_o,
  output logic                    hdr_done_slot_o
);

  assign ring_wr_ptr_o = '0;
  assign ring_full_o = '0;
  assign rec_ready_o = '0;
  assign wr_req_valid_o = '0;
  assign wr_req_o = '0;
  assign wr_data_o = '0;
  assign wr_strb_o = '0;
  assign hdr_done_o = '0;
  assign hdr_done_slot_o = '0;

endmodule
