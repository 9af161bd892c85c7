// SECDED encoder, check bits placed above the data in the code word.
`include "sgr_assert.svh"

module sgr_secded_enc
  import sgr_secded_pkg::*;
#(
  parameter  int unsigned DATA_W  = 64,
  localparam int unsigned CHECK_W = check_width(DATA_W),
  localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
  input  logic [DATA_W-1:0] data_i,
  output logic [CODE_W-1:0] code_o
);

  // The column table is a parameter, so that simulation does not search
  // for the columns on every evaluation.
  typedef logic [DATA_W-1:0][CHECK_W-1:0] column_table_t;

  function automatic column_table_t column_table();
    column_table_t columns;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      columns[i] = CHECK_W'(column(CHECK_W, i));
    end
    return columns;
  endfunction

  localparam column_table_t COLUMNS = column_table();

  logic [CHECK_W-1:0] check;

  always_comb begin
    check = '0;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      if (data_i[i]) begin
        check ^= COLUMNS[i];
      end
    end
  end

  assign code_o = {check, data_i};

  `SGR_ASSERT_INIT(width_legal, CHECK_W <= MAX_CHECK_W)

endmodule
