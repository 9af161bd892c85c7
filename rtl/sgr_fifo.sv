// Synchronous FIFO with valid/ready on both sides, in flops or behind a RAM wrapper.
`include "sgr_assert.svh"

module sgr_fifo #(
  parameter  int unsigned WIDTH   = 32,
  parameter  int unsigned DEPTH   = 4,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  // INPUT
  input  logic               in_valid_i,
  output logic               in_ready_o,
  input  logic [  WIDTH-1:0] in_data_i,
  // OUTPUT
  output logic               out_valid_o,
  input  logic               out_ready_i,
  output logic [  WIDTH-1:0] out_data_o,
  // FILL LEVEL
  output logic [COUNT_W-1:0] count_o
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_RAM = WIDTH * DEPTH > FLOP_MAX_BITS;
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic push;
  logic pop;
  logic [COUNT_W-1:0] count_d;
  logic [COUNT_W-1:0] count_q;
  logic [PTR_W-1:0] wr_ptr_d;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_d;
  logic [PTR_W-1:0] rd_ptr_q;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + PTR_W'(1);
  endfunction

  assign in_ready_o = (count_q != COUNT_W'(DEPTH));
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign count_d = count_q + COUNT_W'(push) - COUNT_W'(pop);
  assign wr_ptr_d = push ? next_ptr(wr_ptr_q) : wr_ptr_q;
  assign count_o = count_q;

  if (!USE_RAM) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];

    assign rd_ptr_d = pop ? next_ptr(rd_ptr_q) : rd_ptr_q;
    assign out_valid_o = (count_q != '0);
    assign out_data_o = mem_q[rd_ptr_q];

    always_ff @(posedge clk_i) begin
      if (push) begin
        mem_q[wr_ptr_q] <= in_data_i;
      end
    end

  end else begin : g_ram

    // OUTPUT QUEUE
    // Reads are issued ahead into a two-entry output queue so that the
    // registered RAM read still gives one transfer per cycle. The read enable
    // counts this cycle's pop, so it depends on out_ready_i.
    localparam int unsigned QUEUE_DEPTH = 2;

    logic read;
    logic read_pending_q;
    logic [1:0] queue_count_d;
    logic [1:0] queue_count_q;
    logic queue_head_d;
    logic queue_head_q;
    logic queue_tail_q;
    logic [WIDTH-1:0] queue_q[QUEUE_DEPTH];
    logic [WIDTH-1:0] ram_rd_data;
    logic [COUNT_W-1:0] stored_q;  // entries written and not yet read from the RAM

    assign read = (stored_q != '0) &&
        (32'(queue_count_q) + 32'(read_pending_q) < QUEUE_DEPTH + 32'(pop));
    assign rd_ptr_d = read ? next_ptr(rd_ptr_q) : rd_ptr_q;
    assign queue_count_d = queue_count_q + 2'(read_pending_q) - 2'(pop);
    assign queue_head_d = pop ? !queue_head_q : queue_head_q;
    assign out_valid_o = (queue_count_q != '0);
    assign out_data_o = queue_q[queue_head_q];

    sgr_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
    ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (read),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (push),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(in_data_i)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_pending_q <= 1'b0;
        queue_count_q <= '0;
        queue_head_q <= 1'b0;
        queue_tail_q <= 1'b0;
        stored_q <= '0;
      end else begin
        read_pending_q <= read;
        queue_count_q  <= queue_count_d;
        queue_head_q   <= queue_head_d;
        if (read_pending_q) begin
          queue_tail_q <= !queue_tail_q;
        end
        stored_q <= stored_q + COUNT_W'(push) - COUNT_W'(read);
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_pending_q) begin
        queue_q[queue_tail_q] <= ram_rd_data;
      end
    end

    `SGR_ASSERT(queue_in_range, 32'(queue_count_q) + 32'(read_pending_q) <= QUEUE_DEPTH)
    `SGR_ASSERT(stored_in_range, stored_q <= count_q)

  end

  // POINTERS AND COUNT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      count_q  <= count_d;
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
    end
  end

  // CHECKS
  `SGR_ASSERT_INIT(depth_legal, DEPTH >= 1 && WIDTH >= 1)
  `SGR_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `SGR_ASSERT_KNOWN(in_ready_known, in_ready_o)
  `SGR_ASSERT(count_in_range, 32'(count_q) <= DEPTH)
  `SGR_ASSERT(no_overflow, count_q == COUNT_W'(DEPTH) |-> !push)
  `SGR_ASSERT(no_underflow, out_valid_o |-> count_q != '0)
  `SGR_ASSERT(out_held, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))

endmodule
