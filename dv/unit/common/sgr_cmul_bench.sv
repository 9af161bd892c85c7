// Random, extreme and tie operands for one complex multiplier shift.
module sgr_cmul_bench
  import sgr_pkg::*;
#(
  parameter int unsigned SHIFT = 14,
  parameter int unsigned PRODUCTS = 20_000
) (
  input  logic clk_i,
  output logic done_o
);

  localparam int unsigned LATENCY = 3;
  localparam longint SAT_MAX = 32767;
  localparam longint SAT_MIN = -32768;

  typedef struct {
    cplx_t p;
    logic  ovf;
  } result_t;

  logic  rst_n;
  logic  en;
  cplx_t a;
  cplx_t b;
  cplx_t p;
  logic  ovf;

  sgr_cmul #(
    .SHIFT(SHIFT)
  ) u_dut (
    .clk_i (clk_i),
    .rst_ni(rst_n),
    .en_i  (en),
    .a_i   (a),
    .b_i   (b),
    .p_o   (p),
    .ovf_o (ovf)
  );

  // REFERENCE
  function automatic longint round_half_even(longint value);
    longint floor_value = value >>> SHIFT;
    longint remainder = value - (floor_value <<< SHIFT);
    longint half = 64'sd1 <<< (SHIFT - 1);
    if (remainder > half || (remainder == half && floor_value[0])) begin
      return floor_value + 1;
    end
    return floor_value;
  endfunction

  function automatic result_t reference(cplx_t x, cplx_t y, ref int unsigned ties);
    longint  re = longint'(x.i) * longint'(y.i) - longint'(x.q) * longint'(y.q);
    longint  im = longint'(x.i) * longint'(y.q) + longint'(x.q) * longint'(y.i);
    longint  half = 64'sd1 <<< (SHIFT - 1);
    longint  mask = (64'sd1 <<< SHIFT) - 1;
    longint  re_round = round_half_even(re);
    longint  im_round = round_half_even(im);
    result_t result;
    ties += int'((re & mask) == half) + int'((im & mask) == half);
    result.ovf = 1'b0;
    if (re_round > SAT_MAX || re_round < SAT_MIN || im_round > SAT_MAX || im_round < SAT_MIN) begin
      result.ovf = 1'b1;
    end
    result.p.i = 16'(re_round > SAT_MAX ? SAT_MAX : (re_round < SAT_MIN ? SAT_MIN : re_round));
    result.p.q = 16'(im_round > SAT_MAX ? SAT_MAX : (im_round < SAT_MIN ? SAT_MIN : im_round));
    return result;
  endfunction

  // STIMULUS
  function automatic logic [15:0] pick_component();
    case ($urandom_range(
        9
    ))
      0: return 16'h8000;
      1: return 16'h7fff;
      2: return 16'h8001;
      3: return 16'(int'($urandom_range(4)) - 2);
      default: return 16'($urandom);
    endcase
  endfunction

  result_t expected[$];
  int unsigned ties;
  int unsigned overflows;
  int unsigned checked;

  // Check after each edge: the output of the oldest of the last LATENCY
  // enabled inputs, held while en is low.
  always @(negedge clk_i) begin
    if (rst_n && expected.size() == LATENCY) begin
      if (p !== expected[0].p || ovf !== expected[0].ovf) begin
        $fatal(1, "%m: got %0d %0d ovf %b, expected %0d %0d ovf %b", $signed(p.i), $signed(p.q),
               ovf, $signed(expected[0].p.i), $signed(expected[0].p.q), expected[0].ovf);
      end
      checked++;
    end
  end

  always @(posedge clk_i) begin
    if (rst_n && en) begin
      expected.push_back(reference(a, b, ties));
      if (expected.size() > LATENCY) begin
        overflows += int'(expected[0].ovf);
        void'(expected.pop_front());
      end
    end
  end

  initial begin
    done_o = 1'b0;
    rst_n = 1'b0;
    en = 1'b0;
    a = '0;
    b = '0;
    repeat (3) @(negedge clk_i);
    if (ovf !== 1'b0) begin
      $fatal(1, "%m: ovf_o not clear in reset");
    end
    rst_n = 1'b1;

    // Ties: 1 times multiples of half an output step
    for (int k = -8; k <= 8; k++) begin
      @(negedge clk_i);
      en  = 1'b1;
      a.i = 16'sd1;
      a.q = 16'sd0;
      b.i = 16'(k * (1 << (SHIFT - 1)));
      b.q = 16'(-k * (1 << (SHIFT - 1)));
    end

    // Random and extreme operands with random stalls
    for (int unsigned n = 0; n < PRODUCTS; n++) begin
      @(negedge clk_i);
      en  = ($urandom_range(3) != 0);
      a.i = pick_component();
      a.q = pick_component();
      b.i = pick_component();
      b.q = pick_component();
    end

    @(negedge clk_i);
    en = 1'b0;
    repeat (4) @(negedge clk_i);
    if (ties == 0 || overflows == 0) begin
      $fatal(1, "%m: %0d ties and %0d overflows reached", ties, overflows);
    end
    $display("%m: %0d checks, %0d ties, %0d overflows", checked, ties, overflows);
    done_o = 1'b1;
  end

endmodule
