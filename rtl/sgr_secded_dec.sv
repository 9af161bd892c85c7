// SECDED decoder: corrects one bit error and flags two.
`include "sgr_assert.svh"

module sgr_secded_dec
  import sgr_secded_pkg::*;
#(
  parameter  int unsigned DATA_W  = 64,
  localparam int unsigned CHECK_W = check_width(DATA_W),
  localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
  input  logic [CODE_W-1:0] code_i,
  output logic [DATA_W-1:0] data_o,
  output logic              single_o,  // one bit corrected, check bits included
  output logic              double_o   // uncorrectable, data passed as read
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

  logic [ DATA_W-1:0] data;
  logic [CHECK_W-1:0] syndrome;
  logic [ DATA_W-1:0] flip;

  assign data = code_i[DATA_W-1:0];

  // SYNDROME
  always_comb begin
    syndrome = code_i[CODE_W-1:DATA_W];
    for (int unsigned i = 0; i < DATA_W; i++) begin
      if (data[i]) begin
        syndrome ^= COLUMNS[i];
      end
    end
  end

  // CORRECTION
  always_comb begin
    for (int unsigned i = 0; i < DATA_W; i++) begin
      flip[i] = (syndrome == COLUMNS[i]);
    end
  end

  // An odd syndrome that matches no column is a multiple error and is
  // reported as double.
  assign data_o   = data ^ flip;
  assign single_o = (flip != '0) || ($countones(syndrome) == 1);
  assign double_o = (syndrome != '0) && !single_o;

  `SGR_ASSERT_INIT(width_legal, CHECK_W <= MAX_CHECK_W)

endmodule
