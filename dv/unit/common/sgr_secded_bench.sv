// Single and double bit errors on one SECDED width.
module sgr_secded_bench #(
  parameter int unsigned DATA_W  = 64,
  parameter int unsigned WORDS   = 40,
  parameter int unsigned DOUBLES = 3000
) (
  input  logic clk_i,
  output logic done_o
);

  localparam int unsigned CHECK_W = (DATA_W == 64) ? 8 : 9;
  localparam int unsigned CODE_W = DATA_W + CHECK_W;

  logic [DATA_W-1:0] data;
  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] flip;
  logic [DATA_W-1:0] decoded;
  logic single;
  logic double;

  sgr_secded_enc #(
    .DATA_W(DATA_W)
  ) u_enc (
    .data_i(data),
    .code_o(code)
  );

  sgr_secded_dec #(
    .DATA_W(DATA_W)
  ) u_dec (
    .code_i  (code ^ flip),
    .data_o  (decoded),
    .single_o(single),
    .double_o(double)
  );

  task automatic expect_result(string what, logic want_single, logic want_double, logic check_data);
    @(posedge clk_i);
    if (single !== want_single || double !== want_double) begin
      $fatal(1, "%m: %s: single %b double %b, data %h flip %h", what, single, double, data, flip);
    end
    if (check_data && decoded !== data) begin
      $fatal(1, "%m: %s: decoded %h, expected %h, flip %h", what, decoded, data, flip);
    end
  endtask

  function automatic logic [DATA_W-1:0] random_word();
    logic [DATA_W-1:0] word;
    for (int unsigned i = 0; i < DATA_W; i += 32) begin
      word[i+:32] = $urandom;
    end
    return word;
  endfunction

  initial begin
    done_o = 1'b0;
    flip   = '0;

    for (int unsigned w = 0; w < WORDS; w++) begin
      case (w)
        0: data = '0;
        1: data = '1;
        default: data = random_word();
      endcase

      // Clean word, then every single-bit error, check bits included
      flip = '0;
      expect_result("clean", 1'b0, 1'b0, 1'b1);
      if (code[DATA_W-1:0] !== data) begin
        $fatal(1, "%m: data bits of the code word differ from the data");
      end
      for (int unsigned bit_index = 0; bit_index < CODE_W; bit_index++) begin
        flip = CODE_W'(1) << bit_index;
        expect_result("single", 1'b1, 1'b0, 1'b1);
      end

      // Sampled double-bit errors
      for (int unsigned n = 0; n < DOUBLES / WORDS; n++) begin
        automatic int unsigned first = $urandom_range(CODE_W - 1);
        automatic int unsigned second = $urandom_range(CODE_W - 2);
        if (second >= first) begin
          second++;
        end
        flip = (CODE_W'(1) << first) | (CODE_W'(1) << second);
        expect_result("double", 1'b0, 1'b1, 1'b0);
      end
    end

    $display("%m: %0d words, every single error and %0d double errors", WORDS, DOUBLES);
    done_o = 1'b1;
  end

endmodule
