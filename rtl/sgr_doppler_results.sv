// Doppler result write queue with two plane buffer write ports.
module sgr_doppler_results
  import sgr_pkg::*;
#(
  parameter  int unsigned NUM_BUFS  = 3,
  parameter  int unsigned WORD_AW   = 11,
  localparam int unsigned BUF_W     = $clog2(NUM_BUFS),
  localparam int unsigned NUM_BANKS = 6,
  localparam int unsigned BANK_W    = $clog2(NUM_BANKS),
  localparam int unsigned WORD_W    = AXI_DATA_W / 2
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  // RESULTS
  input  logic               in_valid_i,
  input  logic [  BUF_W-1:0] in_buf_i,
  input  logic [ BANK_W-1:0] in_bank_i,
  input  logic [WORD_AW-1:0] in_addr_i,
  input  logic               in_done_i,   // last result of the buffer
  input  logic [ WORD_W-1:0] in_data_i,
  // COMPUTE READ OF THIS CYCLE
  input  logic               rd_en_i,
  input  logic [  BUF_W-1:0] rd_buf_i,
  input  logic [ BANK_W-1:0] rd_bank_i,
  output logic               full_o,      // reads must wait
  output logic               empty_o,
  // PLANE BUFFER WRITES
  output logic               wr_en_o,
  output logic [  BUF_W-1:0] wr_buf_o,
  output logic [ BANK_W-1:0] wr_bank_o,
  output logic [WORD_AW-1:0] wr_addr_o,
  output logic [ WORD_W-1:0] wr_data_o,
  output logic               wr2_en_o,
  output logic [  BUF_W-1:0] wr2_buf_o,
  output logic [ BANK_W-1:0] wr2_bank_o,
  output logic [WORD_AW-1:0] wr2_addr_o,
  output logic [ WORD_W-1:0] wr2_data_o,
  output logic               done_o,      // the last result of a buffer is written
  output logic [  BUF_W-1:0] done_buf_o
);

  `include "sgr_assert.svh"

  // In a DDM run the results go back in fold order over every bank, so they
  // meet the reads. They wait here and leave up to two a cycle into banks
  // that the read of the cycle does not use. Reads wait while the queue is
  // nearly full, and then at least one result leaves every cycle, so it
  // never overflows. A TDM plane never meets a read.
  localparam int unsigned DEPTH = 8;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned HOLD = DEPTH - 2;  // fill level that stops reads

  typedef struct packed {
    logic [BUF_W-1:0]   buf_idx;
    logic [BANK_W-1:0]  bank;
    logic [WORD_AW-1:0] addr;
    logic               done;
    logic [WORD_W-1:0]  data;
  } result_t;

  result_t [DEPTH-1:0] queue_q;
  logic    [PTR_W-1:0] head_q;
  logic    [PTR_W-1:0] tail_q;
  logic    [  PTR_W:0] count_q;
  result_t             first;
  result_t             second;
  logic                first_meets_read;
  logic                second_meets_read;
  logic                pop_first;
  logic                pop_second;

  assign full_o = (count_q >= (PTR_W + 1)'(HOLD));
  assign empty_o = (count_q == '0);
  assign first = queue_q[head_q];
  assign second = queue_q[head_q+1'b1];
  assign first_meets_read = rd_en_i && (first.buf_idx == rd_buf_i) && (first.bank == rd_bank_i);
  assign second_meets_read = rd_en_i && (second.buf_idx == rd_buf_i) && (second.bank == rd_bank_i);
  assign pop_first = !empty_o && !first_meets_read;
  assign pop_second = pop_first && (count_q >= (PTR_W + 1)'(2)) && !second_meets_read &&
      !((second.buf_idx == first.buf_idx) && (second.bank == first.bank));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (in_valid_i) begin
        tail_q <= tail_q + 1'b1;
      end
      head_q <= head_q + PTR_W'(pop_first) + PTR_W'(pop_second);
      count_q <= count_q + (PTR_W + 1)'(in_valid_i) - (PTR_W + 1)'(pop_first) -
          (PTR_W + 1)'(pop_second);
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      queue_q[tail_q] <= {in_buf_i, in_bank_i, in_addr_i, in_done_i, in_data_i};
    end
  end

  // WRITES
  assign wr_en_o    = pop_first;
  assign wr_buf_o   = first.buf_idx;
  assign wr_bank_o  = first.bank;
  assign wr_addr_o  = first.addr;
  assign wr_data_o  = first.data;
  assign wr2_en_o   = pop_second;
  assign wr2_buf_o  = second.buf_idx;
  assign wr2_bank_o = second.bank;
  assign wr2_addr_o = second.addr;
  assign wr2_data_o = second.data;

  assign done_o     = (pop_first && first.done) || (pop_second && second.done);
  assign done_buf_o = (pop_second && second.done) ? second.buf_idx : first.buf_idx;

  // CHECKS
  `SGR_ASSERT_INIT(hold_below_depth, HOLD >= 2 && HOLD < DEPTH)
  `SGR_ASSERT(never_overflows, in_valid_i |-> 32'(count_q) < DEPTH)
  `SGR_ASSERT(count_in_depth, 32'(count_q) <= DEPTH)
  `SGR_ASSERT(read_never_meets_write,
              rd_en_i && wr_en_o && rd_buf_i == wr_buf_o |-> rd_bank_i != wr_bank_o)
  `SGR_ASSERT(read_never_meets_second_write,
              rd_en_i && wr2_en_o && rd_buf_i == wr2_buf_o |-> rd_bank_i != wr2_bank_o)
  `SGR_ASSERT(writes_in_two_banks,
              wr2_en_o |-> wr_en_o && (wr_buf_o != wr2_buf_o || wr_bank_o != wr2_bank_o))
  `SGR_ASSERT(one_buffer_done, !(pop_first && first.done && pop_second && second.done))
  `SGR_ASSERT(reads_wait_when_full, full_o |-> !rd_en_i)
  `SGR_ASSERT_KNOWN(empty_known, empty_o)
  `SGR_COVER(result_waits_for_read, !empty_o && first_meets_read)
  `SGR_COVER(two_results, pop_second)
  `SGR_COVER(reads_held, full_o)

endmodule
