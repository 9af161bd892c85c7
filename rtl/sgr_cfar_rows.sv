// CFAR row memory: one bank per row slot, read by column or by row.
module sgr_cfar_rows
  import sgr_pkg::*;
#(
  parameter  int unsigned SLOTS  = 42,
  localparam int unsigned SLOT_W = $clog2(SLOTS),
  localparam int unsigned WORDS  = LOOPS_MAX / 2,
  localparam int unsigned WORD_W = $clog2(WORDS)
) (
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  // CELL WRITES
  input  logic                                         wr_valid_i,
  input  logic [ SLOT_W-1:0]                           wr_slot_i,
  input  logic [ LOOP_W-1:0]                           wr_cell_i,
  input  logic [POWER_W-1:0]                           wr_power_i,
  // COLUMN READS
  input  logic                                         col_en_i,
  input  logic [ WORD_W-1:0]                           col_word_i,
  output logic [  SLOTS-1:0][        1:0][POWER_W-1:0] col_data_o,  // two cycles after col_en_i
  // ROW READS
  input  logic                                         row_en_i,
  input  logic [ SLOT_W-1:0]                           row_slot_i,
  input  logic [ WORD_W-1:0]                           row_word_i,
  output logic [        1:0][POWER_W-1:0]              row_data_o   // three cycles after row_en_i
);

  `include "sgr_assert.svh"

  localparam int unsigned BANK_W = 2 * POWER_W;

  // WRITE REGISTERS
  // The even cell waits for its odd partner so that a word is written whole.
  logic [POWER_W-1:0] even_q;
  logic [  SLOTS-1:0] wr_en_q;
  logic [ WORD_W-1:0] wr_addr_q;
  logic [ BANK_W-1:0] wr_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      even_q    <= '0;
      wr_en_q   <= '0;
      wr_addr_q <= '0;
      wr_data_q <= '0;
    end else begin
      wr_en_q <= '0;
      if (wr_valid_i && !wr_cell_i[0]) begin
        even_q <= wr_power_i;
      end
      if (wr_valid_i && wr_cell_i[0]) begin
        wr_en_q[wr_slot_i] <= 1'b1;
        wr_addr_q          <= WORD_W'(wr_cell_i >> 1);
        wr_data_q          <= {wr_power_i, even_q};
      end
    end
  end

  // READ REGISTERS
  logic [ SLOTS-1:0] rd_en_q;
  logic [WORD_W-1:0] rd_addr_q;
  logic              row_valid_q1;
  logic              row_valid_q2;
  logic [SLOT_W-1:0] row_slot_q1;
  logic [SLOT_W-1:0] row_slot_q2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_en_q      <= '0;
      rd_addr_q    <= '0;
      row_valid_q1 <= 1'b0;
      row_valid_q2 <= 1'b0;
      row_slot_q1  <= '0;
      row_slot_q2  <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        rd_en_q[slot] <= col_en_i || (row_en_i && (32'(row_slot_i) == slot));
      end
      if (col_en_i) begin
        rd_addr_q <= col_word_i;
      end else if (row_en_i) begin
        rd_addr_q <= row_word_i;
      end
      row_valid_q1 <= row_en_i && !col_en_i;
      row_valid_q2 <= row_valid_q1;
      if (row_en_i) begin
        row_slot_q1 <= row_slot_i;
      end
      row_slot_q2 <= row_slot_q1;
    end
  end

  // BANKS
  logic [SLOTS-1:0][BANK_W-1:0] bank_data;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_bank
    sgr_ram_1r1w #(
      .WIDTH(BANK_W),
      .DEPTH(WORDS)
    ) u_bank (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en_q[slot]),
      .rd_addr_i(rd_addr_q),
      .rd_data_o(bank_data[slot]),
      .wr_en_i  (wr_en_q[slot]),
      .wr_addr_i(wr_addr_q),
      .wr_data_i(wr_data_q)
    );

    assign col_data_o[slot] = bank_data[slot];
  end

  // ROW PORT
  logic [BANK_W-1:0] row_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_data_q <= '0;
    end else if (row_valid_q2) begin
      row_data_q <= bank_data[row_slot_q2];
    end
  end

  assign row_data_o = row_data_q;

  // ASSERTIONS
  `SGR_ASSERT_INIT(slots_legal, SLOTS >= 3 && SLOTS <= 64)
  `SGR_ASSERT(one_read_kind, !(col_en_i && row_en_i))
  `SGR_ASSERT(write_slot_in_range, wr_valid_i |-> 32'(wr_slot_i) < SLOTS)
  `SGR_ASSERT(row_slot_in_range, row_en_i |-> 32'(row_slot_i) < SLOTS)

endmodule
