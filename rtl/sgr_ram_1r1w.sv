// Two-port RAM with one read and one write port and a one-cycle registered read.
`include "sgr_assert.svh"

module sgr_ram_1r1w #(
  parameter  int unsigned WIDTH  = 32,
  parameter  int unsigned DEPTH  = 1024,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  // READ PORT
  input  logic              rd_en_i,
  input  logic [ADDR_W-1:0] rd_addr_i,
  output logic [ WIDTH-1:0] rd_data_o,  // data of the last enabled read, held
  // WRITE PORT
  input  logic              wr_en_i,
  input  logic [ADDR_W-1:0] wr_addr_i,
  input  logic [ WIDTH-1:0] wr_data_i
);

`ifdef SYNTHESIS
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = WIDTH * DEPTH > FLOP_MAX_BITS;

  // MACRO CHOICE
  // Candidates are the ASAP7 fakeregfile macros (one read and one write
  // port), in the order of the instance case below. Every array takes the one
  // with the smallest footprint after tiling, each macro counted with a 2 um
  // halo.
  localparam int unsigned NUM_KINDS = 3;
  localparam int unsigned HALO_NM = 2000;

  function automatic int unsigned kind_depth(int unsigned kind);
    case (kind)
      0: return 128;  // fakeregfile_128x64
      1: return 64;  // fakeregfile_64x64
      default: return 32;  // fakeregfile_32x46
    endcase
  endfunction

  function automatic int unsigned kind_width(int unsigned kind);
    case (kind)
      0: return 64;
      1: return 64;
      default: return 46;
    endcase
  endfunction

  function automatic longint unsigned kind_footprint(int unsigned kind);  // nm^2 with halo
    longint unsigned size_x;
    longint unsigned size_y;
    case (kind)
      0: {size_x, size_y} = {64'd8360, 64'd33600};
      1: {size_x, size_y} = {64'd8360, 64'd28000};
      default: {size_x, size_y} = {64'd6080, 64'd16800};
    endcase
    return (size_x + 2 * HALO_NM) * (size_y + 2 * HALO_NM);
  endfunction

  function automatic int unsigned best_kind();
    longint unsigned best_area = '1;
    int unsigned best = 0;
    for (int unsigned kind = 0; kind < NUM_KINDS; kind++) begin
      longint unsigned cols = longint'((WIDTH + kind_width(kind) - 1) / kind_width(kind));
      longint unsigned rows = longint'((DEPTH + kind_depth(kind) - 1) / kind_depth(kind));
      longint unsigned area = cols * rows * kind_footprint(kind);
      if (area < best_area) begin
        best_area = area;
        best = kind;
      end
    end
    return best;
  endfunction
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // A read and a write of the same address in one cycle return the old data.
  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;

  end else begin : g_macros
`ifdef SYNTHESIS
    localparam int unsigned KIND = best_kind();
    localparam int unsigned MACRO_DEPTH = kind_depth(KIND);
    localparam int unsigned MACRO_WIDTH = kind_width(KIND);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    // ADDRESS SPLIT
    logic [MACRO_ADDR_W-1:0] macro_rd_addr;
    logic [MACRO_ADDR_W-1:0] macro_wr_addr;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] wr_row;

    if (ROWS > 1) begin : g_rows
      assign macro_rd_addr = rd_addr_i[MACRO_ADDR_W-1:0];
      assign macro_wr_addr = wr_addr_i[MACRO_ADDR_W-1:0];
      assign rd_row = rd_addr_i[ADDR_W-1:MACRO_ADDR_W];
      assign wr_row = wr_addr_i[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign macro_rd_addr = MACRO_ADDR_W'(rd_addr_i);
      assign macro_wr_addr = MACRO_ADDR_W'(wr_addr_i);
      assign rd_row = '0;
      assign wr_row = '0;
    end

    logic [COLS*MACRO_WIDTH-1:0] wr_data_wide;
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] rd_data_rows;

    assign wr_data_wide = (COLS * MACRO_WIDTH)'(wr_data_i);

    // MACRO ARRAY
    // The macros are taken to return old data on a read and write of one
    // address, as the behavioural model does. No simulation model of them is
    // kept, so this is not checked here.
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_rd_en;
      logic row_wr_en;

      assign row_rd_en = rd_en_i && (rd_row == ROW_W'(r));
      assign row_wr_en = wr_en_i && (wr_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_WIDTH-1:0] wd;
        logic [MACRO_WIDTH-1:0] rd;

        assign wd = wr_data_wide[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign rd_data_rows[r][c*MACRO_WIDTH+:MACRO_WIDTH] = rd;

        case (KIND)
          0: begin : g_m
            fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_rd_en),
              .raddr_in (macro_rd_addr),
              .rdata_out(rd),
              .wclk     (clk_i),
              .wen_in   (row_wr_en),
              .waddr_in (macro_wr_addr),
              .wdata_in (wd),
              .wmask_in ('1)
            );
          end
          1: begin : g_m
            fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_rd_en),
              .raddr_in (macro_rd_addr),
              .rdata_out(rd),
              .wclk     (clk_i),
              .wen_in   (row_wr_en),
              .waddr_in (macro_wr_addr),
              .wdata_in (wd),
              .wmask_in ('1)
            );
          end
          2: begin : g_m
            fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_rd_en),
              .raddr_in (macro_rd_addr),
              .rdata_out(rd),
              .wclk     (clk_i),
              .wen_in   (row_wr_en),
              .waddr_in (macro_wr_addr),
              .wdata_in (wd),
              .wmask_in ('1)
            );
          end
        endcase
      end
    end

    // READ HOLD
    // The macro output is undefined after an idle cycle, so it is used only
    // in the cycle after a read and a hold register keeps it afterwards.
    logic read_q;
    logic [ROW_W-1:0] rd_row_q;
    logic [WIDTH-1:0] hold_q;
    logic [WIDTH-1:0] macro_rd_data;

    assign macro_rd_data = rd_data_rows[rd_row_q][WIDTH-1:0];

    always_ff @(posedge clk_i) begin
      read_q <= rd_en_i;
      if (rd_en_i) begin
        rd_row_q <= rd_row;
      end
      if (read_q) begin
        hold_q <= macro_rd_data;
      end
    end

    assign rd_data_o = read_q ? macro_rd_data : hold_q;
`endif
  end

  // CHECKS
`ifndef SYNTHESIS
  // Checks start after the first clock edge because the wrapper has no
  // reset and the enables may be unknown before the user logic is reset.
  logic check_en;

  initial begin
    check_en = 1'b0;
    @(posedge clk_i);
    check_en = 1'b1;
  end
`endif

  `SGR_ASSERT_INIT(depth_legal, DEPTH >= 2 && WIDTH >= 1)
  `SGR_ASSERT_CLK(rd_addr_in_range, rd_en_i |-> 32'(rd_addr_i) < DEPTH, clk_i, check_en)
  `SGR_ASSERT_CLK(wr_addr_in_range, wr_en_i |-> 32'(wr_addr_i) < DEPTH, clk_i, check_en)
  `SGR_ASSERT_CLK(enables_known, !$isunknown({rd_en_i, wr_en_i}), clk_i, check_en)

endmodule
