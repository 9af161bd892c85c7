`timescale 1ns / 1ps

module tb_gates_reset;
  import sgr_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned AFTER_CYCLES = 400;
  localparam logic [31:0] ID_VALUE = 32'h5352_0102;
  localparam logic [APB_ADDR_W-1:0] ID_ADDR = 'h000;
  localparam logic [APB_ADDR_W-1:0] STATUS_ADDR = 'h00C;
  localparam logic [APB_ADDR_W-1:0] IRQ_STATUS_ADDR = 'h010;

  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'b1;

  // SAMPLE PORTS
  logic [ NUM_PORTS-1:0]                  tvalid = '0;
  logic [ NUM_PORTS-1:0]                  tready;
  logic [ NUM_PORTS-1:0][AXIS_DATA_W-1:0] tdata = '0;
  logic [ NUM_PORTS-1:0][AXIS_USER_W-1:0] tuser = '0;
  logic [ NUM_PORTS-1:0]                  tlast = '0;

  // AXI4 MASTER
  logic [  AXI_ID_W-1:0]                  awid;
  logic [AXI_ADDR_W-1:0]                  awaddr;
  logic [ AXI_LEN_W-1:0]                  awlen;
  logic [           2:0]                  awsize;
  logic [           1:0]                  awburst;
  logic [           3:0]                  awcache;
  logic [           2:0]                  awprot;
  logic                                   awvalid;
  logic                                   awready = 1'b1;
  logic [AXI_DATA_W-1:0]                  wdata;
  logic [AXI_STRB_W-1:0]                  wstrb;
  logic                                   wlast;
  logic                                   wvalid;
  logic                                   wready = 1'b1;
  logic [  AXI_ID_W-1:0]                  bid = '0;
  logic [           1:0]                  bresp = '0;
  logic                                   bvalid = 1'b0;
  logic                                   bready;
  logic [  AXI_ID_W-1:0]                  arid;
  logic [AXI_ADDR_W-1:0]                  araddr;
  logic [ AXI_LEN_W-1:0]                  arlen;
  logic [           2:0]                  arsize;
  logic [           1:0]                  arburst;
  logic [           3:0]                  arcache;
  logic [           2:0]                  arprot;
  logic                                   arvalid;
  logic                                   arready = 1'b1;
  logic [  AXI_ID_W-1:0]                  rid = '0;
  logic [AXI_DATA_W-1:0]                  rdata = '0;
  logic [           1:0]                  rresp = '0;
  logic                                   rlast = 1'b0;
  logic                                   rvalid = 1'b0;
  logic                                   rready;

  // APB4 SLAVE
  logic                                   psel = 1'b0;
  logic                                   penable = 1'b0;
  logic                                   pwrite = 1'b0;
  logic [APB_ADDR_W-1:0]                  paddr = '0;
  logic [APB_DATA_W-1:0]                  pwdata = '0;
  logic [           3:0]                  pstrb = '0;
  logic [           2:0]                  pprot = '0;
  logic [APB_DATA_W-1:0]                  prdata;
  logic                                   pready;
  logic                                   pslverr;

  logic                                   irq;

  sgr_top u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .s_axis_tvalid_i(tvalid),
    .s_axis_tready_o(tready),
    .s_axis_tdata_i (tdata),
    .s_axis_tuser_i (tuser),
    .s_axis_tlast_i (tlast),
    .m_axi_awid_o   (awid),
    .m_axi_awaddr_o (awaddr),
    .m_axi_awlen_o  (awlen),
    .m_axi_awsize_o (awsize),
    .m_axi_awburst_o(awburst),
    .m_axi_awcache_o(awcache),
    .m_axi_awprot_o (awprot),
    .m_axi_awvalid_o(awvalid),
    .m_axi_awready_i(awready),
    .m_axi_wdata_o  (wdata),
    .m_axi_wstrb_o  (wstrb),
    .m_axi_wlast_o  (wlast),
    .m_axi_wvalid_o (wvalid),
    .m_axi_wready_i (wready),
    .m_axi_bid_i    (bid),
    .m_axi_bresp_i  (bresp),
    .m_axi_bvalid_i (bvalid),
    .m_axi_bready_o (bready),
    .m_axi_arid_o   (arid),
    .m_axi_araddr_o (araddr),
    .m_axi_arlen_o  (arlen),
    .m_axi_arsize_o (arsize),
    .m_axi_arburst_o(arburst),
    .m_axi_arcache_o(arcache),
    .m_axi_arprot_o (arprot),
    .m_axi_arvalid_o(arvalid),
    .m_axi_arready_i(arready),
    .m_axi_rid_i    (rid),
    .m_axi_rdata_i  (rdata),
    .m_axi_rresp_i  (rresp),
    .m_axi_rlast_i  (rlast),
    .m_axi_rvalid_i (rvalid),
    .m_axi_rready_o (rready),
    .psel_i         (psel),
    .penable_i      (penable),
    .pwrite_i       (pwrite),
    .paddr_i        (paddr),
    .pwdata_i       (pwdata),
    .pstrb_i        (pstrb),
    .pprot_i        (pprot),
    .prdata_o       (prdata),
    .pready_o       (pready),
    .pslverr_o      (pslverr),
    .irq_o          (irq)
  );

  always #1 clk = !clk;

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checked = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    if (errors <= 40) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // CONTROL OUTPUTS
  // Sampled a quarter cycle before the rising edge, where the cell outputs
  // have settled. Every one must be 0 or 1 on every cycle. While rst_ni is
  // low, ready and valid outputs must also be low.
  event sampled;

  task automatic check_known(input string name, input logic [NUM_PORTS-1:0] value);
    if ($isunknown(value)) fail($sformatf("%s is %b", name, value));
  endtask

  task automatic check_low(input string name, input logic [NUM_PORTS-1:0] value);
    if (value !== '0) fail($sformatf("%s is %b in reset", name, value));
  endtask

  always @(negedge clk) begin
    #0.75;
    check_known("s_axis_tready_o", tready);
    check_known("pready_o", NUM_PORTS'(pready));
    check_known("pslverr_o", NUM_PORTS'(pslverr));
    check_known("m_axi_awvalid_o", NUM_PORTS'(awvalid));
    check_known("m_axi_wvalid_o", NUM_PORTS'(wvalid));
    check_known("m_axi_bready_o", NUM_PORTS'(bready));
    check_known("m_axi_arvalid_o", NUM_PORTS'(arvalid));
    check_known("m_axi_rready_o", NUM_PORTS'(rready));
    check_known("irq_o", NUM_PORTS'(irq));
    if (!rst_n) begin
      check_low("s_axis_tready_o", tready);
      check_low("pready_o", NUM_PORTS'(pready));
      check_low("m_axi_awvalid_o", NUM_PORTS'(awvalid));
      check_low("m_axi_wvalid_o", NUM_PORTS'(wvalid));
      check_low("m_axi_bready_o", NUM_PORTS'(bready));
      check_low("m_axi_arvalid_o", NUM_PORTS'(arvalid));
      check_low("m_axi_rready_o", NUM_PORTS'(rready));
    end
    checked++;
    ->sampled;
  end

  // APB READ
  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                          output logic error);
    bit done;
    int unsigned waited;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    do begin
      @(sampled);
      done  = (pready === 1'b1) || waited > 100;
      data  = prdata;
      error = pslverr;
      waited++;
      @(negedge clk);
    end while (!done);
    if (waited > 100) fail($sformatf("APB read of 0x%h never completed", addr));
    psel = 1'b0;
    penable = 1'b0;
  endtask

  logic [APB_DATA_W-1:0] value;
  logic                  error;

  // Reset falls at time 0, so the asynchronous reset sees an edge.
  initial begin
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    repeat (100) @(negedge clk);

    apb_read(ID_ADDR, value, error);
    if (value !== ID_VALUE || error !== 1'b0) begin
      fail($sformatf("ID reads %h with PSLVERR %b", value, error));
    end
    apb_read(STATUS_ADDR, value, error);
    if (value[0] !== 1'b1 || error !== 1'b0) begin
      fail($sformatf("STATUS reads %h with PSLVERR %b, IDLE expected", value, error));
    end
    apb_read(IRQ_STATUS_ADDR, value, error);
    if (value !== '0 || error !== 1'b0) begin
      fail($sformatf("IRQ_STATUS reads %h with PSLVERR %b, 0 expected", value, error));
    end
    repeat (AFTER_CYCLES - 100) @(negedge clk);

    $display("%0d cycles checked, %0d of them in reset", checked, RESET_CYCLES);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
