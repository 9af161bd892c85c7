// Shared AXI4 master with burst arbitration and read tags.
module sgr_mem_port
  import sgr_pkg::*;
(
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  // WRITE CLIENTS
  input  logic [NUM_WR_CLIENTS-1:0]                    wr_req_valid_i,
  output logic [NUM_WR_CLIENTS-1:0]                    wr_req_ready_o,
  input  wr_req_t [NUM_WR_CLIENTS-1:0]                 wr_req_i,
  input  beat_t [NUM_WR_CLIENTS-1:0]                   wr_data_i,
  input  strb_t [NUM_WR_CLIENTS-1:0]                   wr_strb_i,
  output logic [NUM_WR_CLIENTS-1:0]                    wr_data_pop_o,
  output logic [NUM_WR_CLIENTS-1:0]                    wr_done_o,
  output logic [NUM_WR_CLIENTS-1:0]                    wr_err_o,
  // READ CLIENTS
  input  logic [NUM_RD_CLIENTS-1:0]                    rd_req_valid_i,
  output logic [NUM_RD_CLIENTS-1:0]                    rd_req_ready_o,
  input  rd_req_t [NUM_RD_CLIENTS-1:0]                 rd_req_i,
  output logic [NUM_RD_CLIENTS-1:0]                    rd_resp_valid_o,
  output rd_resp_t                                     rd_resp_o,
  // ERROR LOG AND COUNTERS
  output logic                                         err_valid_o,
  output logic                                         err_write_o,
  output logic [1:0]                                   err_client_o,
  output logic [1:0]                                   err_resp_o,
  output addr_t                                        err_addr_o,
  output logic [NUM_WR_CLIENTS+NUM_RD_CLIENTS-1:0][31:0] stat_beats_o,
  output logic [NUM_WR_CLIENTS+NUM_RD_CLIENTS-1:0][31:0] stat_bursts_o,
  output logic [NUM_WR_CLIENTS+NUM_RD_CLIENTS-1:0][31:0] stat_active_o,
  output logic                                         idle_o,
  // AXI4 MASTER
  output logic [AXI_ID_W-1:0]                          m_axi_awid_o,
  output addr_t                                        m_axi_awaddr_o,
  output logic [AXI_LEN_W-1:0]                         m_axi_awlen_o,
  output logic [2:0]                                   m_axi_awsize_o,
  output logic [1:0]                                   m_axi_awburst_o,
  output logic [3:0]                                   m_axi_awcache_o,
  output logic [2:0]                                   m_axi_awprot_o,
  output logic                                         m_axi_awvalid_o,
  input  logic                                         m_axi_awready_i,
  output beat_t                                        m_axi_wdata_o,
  output strb_t                                        m_axi_wstrb_o,
  output logic                                         m_axi_wlast_o,
  output logic                                         m_axi_wvalid_o,
  input  logic                                         m_axi_wready_i,
  input  logic [AXI_ID_W-1:0]                          m_axi_bid_i,
  input  logic [1:0]                                   m_axi_bresp_i,
  input  logic                                         m_axi_bvalid_i,
  output logic                                         m_axi_bready_o,
  output logic [AXI_ID_W-1:0]                          m_axi_arid_o,
  output addr_t                                        m_axi_araddr_o,
  output logic [AXI_LEN_W-1:0]                         m_axi_arlen_o,
  output logic [2:0]                                   m_axi_arsize_o,
  output logic [1:0]                                   m_axi_arburst_o,
  output logic [3:0]                                   m_axi_arcache_o,
  output logic [2:0]                                   m_axi_arprot_o,
  output logic                                         m_axi_arvalid_o,
  input  logic                                         m_axi_arready_i,
  input  logic [AXI_ID_W-1:0]                          m_axi_rid_i,
  input  beat_t                                        m_axi_rdata_i,
  input  logic [1:0]                                   m_axi_rresp_i,
  input  logic                                         m_axi_rlast_i,
  input  logic                                         m_axi_rvalid_i,
  output logic                                         m_axi_rready_o
);

  assign wr_req_ready_o = '0;
  assign wr_data_pop_o = '0;
  assign wr_done_o = '0;
  assign wr_err_o = '0;
  assign rd_req_ready_o = '0;
  assign rd_resp_valid_o = '0;
  assign rd_resp_o = '0;
  assign err_valid_o = '0;
  assign err_write_o = '0;
  assign err_client_o = '0;
  assign err_resp_o = '0;
  assign err_addr_o = '0;
  assign stat_beats_o = '0;
  assign stat_bursts_o = '0;
  assign stat_active_o = '0;
  assign idle_o = '0;
  assign m_axi_awid_o = '0;
  assign m_axi_awaddr_o = '0;
  assign m_axi_awlen_o = '0;
  assign m_axi_awsize_o = '0;
  assign m_axi_awburst_o = '0;
  assign m_axi_awcache_o = '0;
  assign m_axi_awprot_o = '0;
  assign m_axi_awvalid_o = '0;
  assign m_axi_wdata_o = '0;
  assign m_axi_wstrb_o = '0;
  assign m_axi_wlast_o = '0;
  assign m_axi_wvalid_o = '0;
  assign m_axi_bready_o = '0;
  assign m_axi_arid_o = '0;
  assign m_axi_araddr_o = '0;
  assign m_axi_arlen_o = '0;
  assign m_axi_arsize_o = '0;
  assign m_axi_arburst_o = '0;
  assign m_axi_arcache_o = '0;
  assign m_axi_arprot_o = '0;
  assign m_axi_arvalid_o = '0;
  assign m_axi_rready_o = '0;

endmodule
