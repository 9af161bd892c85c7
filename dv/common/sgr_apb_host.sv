module sgr_apb_host
  import sgr_pkg::*;
#(
  parameter int unsigned TIMEOUT        = 1000,  // cycles of PREADY low before the test fails
  parameter bit          FATAL_ON_ERROR = 1'b1
) (
  input  logic                  clk_i,
  output logic                  psel_o,
  output logic                  penable_o,
  output logic                  pwrite_o,
  output logic [APB_ADDR_W-1:0] paddr_o,
  output logic [APB_DATA_W-1:0] pwdata_o,
  output logic [           3:0] pstrb_o,
  output logic [           2:0] pprot_o,
  input  logic [APB_DATA_W-1:0] prdata_i,
  input  logic                  pready_i,
  input  logic                  pslverr_i
);

  int unsigned errors = 0;
  int unsigned accesses = 0;
  int unsigned wait_states = 0;  // of the last access
  bit          fatal_on_error = FATAL_ON_ERROR;
  bit          busy = 1'b0;

  initial begin
    psel_o    = 1'b0;
    penable_o = 1'b0;
    pwrite_o  = 1'b0;
    paddr_o   = '0;
    pwdata_o  = '0;
    pstrb_o   = '0;
    pprot_o   = '0;
  end

  function automatic void report(string message);
    errors++;
    $display("%0t sgr_apb_host %m: %s", $time, message);
    if (fatal_on_error) $fatal(1, "TEST FAILED APB: %s", message);
  endfunction

  // Inputs change on the falling edge and the response is taken on the rising edge, so a slave
  // that decodes PREADY combinationally is sampled after it has settled.
  task automatic access (input logic [APB_ADDR_W-1:0] addr, input bit write,
                         input logic [APB_DATA_W-1:0] wdata, input logic [3:0] strb,
                         output logic [APB_DATA_W-1:0] rdata, input bit expect_error);
    if (busy) $fatal(1, "TEST FAILED APB: overlapping accesses from two processes");
    busy = 1'b1;

    // Setup
    if (clk_i) @(negedge clk_i);
    psel_o    = 1'b1;
    penable_o = 1'b0;
    pwrite_o  = write;
    paddr_o   = addr;
    pwdata_o  = write ? wdata : '0;
    pstrb_o   = write ? strb : 4'h0;
    pprot_o   = 3'b000;
    @(posedge clk_i);

    // Access
    @(negedge clk_i);
    penable_o   = 1'b1;
    wait_states = 0;
    forever begin
      @(posedge clk_i);
      if (pready_i === 1'b1) break;
      if (pready_i !== 1'b0) report($sformatf("PREADY is %b at address %h", pready_i, addr));
      wait_states++;
      if (wait_states >= TIMEOUT) begin
        $fatal(1, "TEST FAILED APB: no PREADY for %0d cycles at address %h", TIMEOUT, addr);
      end
    end
    rdata = prdata_i;
    if ($isunknown(pslverr_i)) report($sformatf("PSLVERR unknown at address %h", addr));
    if (!write && !pslverr_i && $isunknown(prdata_i)) begin
      report($sformatf("PRDATA unknown at address %h", addr));
    end
    if (pslverr_i !== expect_error) begin
      report($sformatf(
             "%s at %h: PSLVERR %b, expected %b",
             write ? "write" : "read",
             addr,
             pslverr_i,
             expect_error
             ));
    end
    accesses++;

    @(negedge clk_i);
    psel_o    = 1'b0;
    penable_o = 1'b0;
    busy = 1'b0;
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                       input bit expect_error = 1'b0, input logic [3:0] strb = 4'hf);
    logic [APB_DATA_W-1:0] unused;
    access (addr, 1'b1, data, strb, unused, expect_error);
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                      input bit expect_error = 1'b0);
    access (addr, 1'b0, '0, 4'h0, data, expect_error);
  endtask

  task automatic read_check(input logic [APB_ADDR_W-1:0] addr,
                            input logic [APB_DATA_W-1:0] expected,
                            input logic [APB_DATA_W-1:0] mask = '1);
    logic [APB_DATA_W-1:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      report($sformatf("read %h: %h, expected %h (mask %h)", addr, data, expected, mask));
    end
  endtask

endmodule
