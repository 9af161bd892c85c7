// Delay line of lanes in lockstep on one one-port RAM, two steps per row.
`include "sgr_assert.svh"

module sgr_fft_line #(
  parameter int unsigned WIDTH = 66,  // one step of every lane
  parameter int unsigned DEPTH = 512  // line length in full-span mode
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             en_i,    // lane advance
  input  logic             half_i,  // line runs at DEPTH / 2
  input  logic [WIDTH-1:0] in_i,
  output logic [WIDTH-1:0] out_o    // in_i of DEPTH (or DEPTH / 2) steps before
);

  localparam int unsigned MIN_LENGTH = 6;
  localparam int unsigned ROWS = DEPTH / 2;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned ROW_W = PTR_W - 1;
  localparam int unsigned ROW_BITS = 2 * WIDTH;

  // POINTER
  logic [PTR_W-1:0] ptr_q;
  logic [PTR_W-1:0] ptr_mask;
  logic [PTR_W-1:0] addr;
  logic [ROW_W-1:0] row_mask;
  logic [ROW_W-1:0] row;
  logic [ROW_W-1:0] read_row;
  logic [ROW_W-1:0] write_row;
  logic odd;

  assign ptr_mask = half_i ? PTR_W'(DEPTH / 2 - 1) : PTR_W'(DEPTH - 1);
  assign row_mask = half_i ? ROW_W'(ROWS / 2 - 1) : ROW_W'(ROWS - 1);
  assign addr = ptr_q & ptr_mask;
  assign odd = addr[0];
  assign row = addr[PTR_W-1:1];

  // An even step fetches the row whose words are due two and three steps
  // later. An odd step stores the row whose words were made two and three
  // steps earlier, which leaves the row register a full step of slack.
  assign read_row = (row + ROW_W'(1)) & row_mask;
  assign write_row = (row - ROW_W'(1)) & row_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else if (en_i) begin
      ptr_q <= (addr + PTR_W'(1)) & ptr_mask;
    end
  end

  // WRITE SIDE
  logic [   WIDTH-1:0] even_word_q;  // first word of the row being made
  logic [ROW_BITS-1:0] write_data_q;  // last complete row

  always_ff @(posedge clk_i) begin
    if (en_i && !odd) begin
      even_word_q <= in_i;
    end
    if (en_i && odd) begin
      write_data_q <= {in_i, even_word_q};
    end
  end

  // RAM
  logic read_req;
  logic write_req;
  logic [ROW_BITS-1:0] ram_rdata;

  assign read_req  = en_i && !odd;
  assign write_req = en_i && odd;

  sgr_ram_1p #(
    .WIDTH(ROW_BITS),
    .DEPTH(ROWS)
  ) u_ram (
    .clk_i  (clk_i),
    .en_i   (read_req || write_req),
    .we_i   (write_req),
    .addr_i (write_req ? write_row : read_row),
    .wdata_i(write_data_q),
    .rdata_o(ram_rdata)
  );

  // READ REGISTER
  // The RAM holds its output until the next read, which is two steps away,
  // so the row is taken on the odd step in between, however long the lane
  // stalled.
  logic [ROW_BITS-1:0] read_data_q;
  logic [         1:0] read_words_q;  // words of the read register not yet given out

  always_ff @(posedge clk_i) begin
    if (en_i && odd) begin
      read_data_q <= ram_rdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_words_q <= '0;
    end else if (en_i) begin
      if (odd) begin
        read_words_q <= 2'd2;
      end else if (read_words_q != '0) begin
        read_words_q <= read_words_q - 2'd1;
      end
    end
  end

  assign out_o = odd ? read_data_q[ROW_BITS-1:WIDTH] : read_data_q[WIDTH-1:0];

  // CHECKS
  logic [PTR_W:0] length;

  assign length = half_i ? (PTR_W + 1)'(DEPTH / 2) : (PTR_W + 1)'(DEPTH);

  `SGR_ASSERT_INIT(depth_legal, DEPTH / 2 >= MIN_LENGTH && DEPTH == (1 << PTR_W))
  `SGR_ASSERT(length_legal, en_i |-> 32'(length) >= MIN_LENGTH)
  `SGR_ASSERT(one_access, !(read_req && write_req))
  `SGR_ASSERT(stall_no_access, !en_i |-> !read_req && !write_req)
  `SGR_ASSERT(read_register_free, en_i && odd |-> read_words_q <= 2'd1)
  `SGR_ASSERT(read_register_order, en_i && !odd && read_words_q != '0 |-> read_words_q == 2'd2)
  `SGR_ASSERT_KNOWN(en_known, en_i)

endmodule
