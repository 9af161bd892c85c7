// Chirp read-out order and the channel-pair output beat of the ingress.
`include "sgr_assert.svh"

module sgr_ingress_read
  import sgr_pkg::*;
(
  input  logic                                               clk_i,
  input  logic                                               rst_ni,
  // HALVES
  input  logic        [          1:0]                        tag_valid_i,
  input  chirp_desc_t [          1:0]                        tag_desc_i,
  input  err_flags_t  [          1:0]                        tag_err_i,
  input  logic        [NUM_PORTS-1:0][       1:0][RANGE_W:0] bank_count_i,
  input  logic                                               older_i,
  input  logic        [          1:0]                        complete_i,
  input  logic        [          1:0]                        abort_release_i,
  input  logic        [          1:0][NUM_RX-1:0][SUM_W-1:0] sum_i_i,
  input  logic        [          1:0][NUM_RX-1:0][SUM_W-1:0] sum_q_i,
  output logic        [          1:0]                        reading_o,
  output logic        [          1:0]                        read_release_o,
  // BUFFER READ
  input  logic                                               read_ready_i,
  output logic                                               read_o,
  output logic                                               read_half_o,
  output logic        [   PAIR_W-1:0]                        read_pair_o,
  output logic        [  RANGE_W-1:0]                        read_index_o,
  output logic                                               read_last_o,
  output logic                                               read_zero_o,
  // BUFFER QUEUE HEAD
  input  logic                                               head_valid_i,
  input  logic                                               head_half_i,
  input  logic        [   PAIR_W-1:0]                        head_pair_i,
  input  logic        [  RANGE_W-1:0]                        head_index_i,
  input  logic                                               head_last_i,
  input  cplx_t       [          1:0]                        head_sample_i,
  input  logic                                               head_double_i,
  output logic                                               head_pop_o,
  // CHANNEL-PAIR STREAM
  output logic                                               beat_valid_o,
  input  logic                                               beat_ready_i,
  output pair_beat_t                                         beat_o
);

  localparam int unsigned PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

  // READ OUT
  // A chirp is read pair by pair through the buffer's queue. The next
  // complete half may start while the tail of the previous one is still in
  // the queue.
  logic               rd_active_q;
  logic               rd_half_q;
  logic [ PAIR_W-1:0] rd_pair_q;
  logic [RANGE_W-1:0] rd_index_q;
  logic [        1:0] reading_q;
  logic [        1:0] read_release;
  logic               rd_candidate;
  logic               rd_start;
  logic               rd_issue;
  logic               rd_issue_last;
  logic [RANGE_W-1:0] rd_last_index;
  logic [ PORT_W-1:0] rd_port;
  logic               head_pop;

  always_comb begin
    rd_candidate = tag_valid_i[1];
    if (tag_valid_i == 2'b11) begin
      rd_candidate = reading_q[older_i] ? !older_i : older_i;
    end
  end

  // The next chirp may start in the cycle of the last read, so reads keep pace with T = F
  assign rd_start = (!rd_active_q || (rd_issue && rd_issue_last)) && complete_i[rd_candidate] &&
      !reading_q[rd_candidate] && !abort_release_i[rd_candidate];
  assign rd_last_index = RANGE_W'((32'd1 << tag_desc_i[rd_half_q].n_log2) - 1);
  assign rd_issue = rd_active_q && read_ready_i;
  assign rd_issue_last = rd_pair_q == PAIR_W'(NUM_PAIRS - 1) && rd_index_q == rd_last_index;

  // Pair j is in port j / 2
  if (NUM_PORTS > 1) begin : g_pair_port
    assign rd_port = rd_pair_q[PAIR_W-1:1];
  end else begin : g_one_port
    assign rd_port = '0;
  end

  // Samples past a port's count, and every sample of a slot error, are zero and not read
  assign read_zero_o = tag_err_i[rd_half_q].slot_error ||
      (RANGE_W + 1)'(rd_index_q) >= bank_count_i[rd_port][rd_half_q];

  assign read_o = rd_issue;
  assign read_half_o = rd_half_q;
  assign read_pair_o = rd_pair_q;
  assign read_index_o = rd_index_q;
  assign read_last_o = rd_issue_last;

  assign head_pop = head_valid_i && beat_ready_i;
  assign head_pop_o = head_pop;

  for (genvar h = 0; h < 2; h++) begin : g_read_release
    assign read_release[h] = head_pop && head_last_i && head_half_i == 1'(h);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q <= 1'b0;
      rd_half_q   <= 1'b0;
      rd_pair_q   <= '0;
      rd_index_q  <= '0;
      reading_q   <= '0;
    end else begin
      if (rd_start) begin
        rd_active_q <= 1'b1;
        rd_half_q <= rd_candidate;
        rd_pair_q <= '0;
        rd_index_q <= '0;
        reading_q[rd_candidate] <= 1'b1;
      end else if (rd_issue) begin
        if (rd_index_q == rd_last_index) begin
          rd_index_q <= '0;
          rd_pair_q  <= rd_pair_q + 1'b1;
          if (rd_issue_last) begin
            rd_active_q <= 1'b0;
          end
        end else begin
          rd_index_q <= rd_index_q + 1'b1;
        end
      end
      for (int h = 0; h < 2; h++) begin
        if (read_release[h]) begin
          reading_q[h] <= 1'b0;
        end
      end
    end
  end

  assign reading_o = reading_q;
  assign read_release_o = read_release;

  // OUTPUT BEAT
  always_comb begin
    beat_o = '0;
    beat_o.desc = tag_desc_i[head_half_i];
    beat_o.desc.err = tag_err_i[head_half_i];
    beat_o.desc.err.ecc_double = tag_err_i[head_half_i].ecc_double || head_double_i;
    beat_o.pair = head_pair_i;
    beat_o.index = head_index_i;
    beat_o.last = head_last_i;
    beat_o.sample = head_sample_i;
    for (int k = 0; k < 2; k++) begin
      logic [RX_W-1:0] x;
      x = RX_W'(2 * head_pair_i + PAIR_W'(k));
      if (!tag_err_i[head_half_i].slot_error) begin
        beat_o.sum_i[k] = sum_i_i[head_half_i][x];
        beat_o.sum_q[k] = sum_q_i[head_half_i][x];
      end
    end
  end

  assign beat_valid_o = head_valid_i;

  // CHECKS
  `SGR_ASSERT(beat_stable, beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(beat_o.sample)
                           && $stable(beat_o.index) && $stable(beat_o.pair))
  `SGR_ASSERT(read_only_complete_half, rd_start |-> complete_i[rd_candidate])
  `SGR_ASSERT(read_half_in_use, rd_active_q |-> tag_valid_i[rd_half_q] && reading_q[rd_half_q])
  `SGR_ASSERT(release_read_half, (read_release & ~reading_q) == '0)
  `SGR_ASSERT_KNOWN(beat_valid_known, beat_valid_o)

endmodule
