// Range FFT sizes, with and without stage scaling, and every scaling pattern per size.
module sgr_cover_range
  import sgr_pkg::*;
(
  input logic             clk_i,
  input logic             rst_ni,
  input frame_ctx_t [1:0] ctx_i,
  input logic             in_valid_i,
  input logic             in_ready_i,
  input lane_beat_t       in_i
);

  logic chirp_start;
  logic [9:0] stages_used;
  logic scaled;
  logic [NLOG2_W-1:0] size_log2;

  assign chirp_start = in_valid_i && in_ready_i && in_i.index == '0 && in_i.pair == '0;
  assign size_log2 = in_i.desc.n_log2;
  assign stages_used = 10'((32'(1) << size_log2) - 1);
  assign scaled = (ctx_i[in_i.desc.slot].prof.range_scale & stages_used) != '0;

  // PATTERNS SEEN
  // Each size keeps a bitmap of the patterns of its used stages. The maps
  // start at zero and a reset leaves them, so that chirps before and after a
  // reset in one test count together.
  localparam int unsigned SIZES = 4;  // 128 to 1024 points

  logic [9:0] pattern;
  logic [1:0] size_index;
  logic size_counted;
  logic new_pattern;
  logic [1023:0] seen[SIZES];
  int unsigned distinct[SIZES];

  initial begin
    for (int unsigned size = 0; size < SIZES; size++) begin
      seen[size] = '0;
      distinct[size] = 0;
    end
  end

  assign pattern = ctx_i[in_i.desc.slot].prof.range_scale & stages_used;
  assign size_index = 2'(size_log2 - 7);
  assign size_counted = size_log2 >= 7 && size_log2 <= 10;
  assign new_pattern = chirp_start && size_counted && !seen[size_index][pattern];

  always @(posedge clk_i) begin
    if (rst_ni && new_pattern) begin
      seen[size_index][pattern] <= 1'b1;
      distinct[size_index] <= distinct[size_index] + 1;
    end
  end

  // SCALED
  size_128_scaled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) chirp_start && size_log2 == 7 && scaled);
  size_256_scaled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) chirp_start && size_log2 == 8 && scaled);
  size_512_scaled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) chirp_start && size_log2 == 9 && scaled);
  size_1024_scaled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) chirp_start && size_log2 == 10 && scaled);

  // UNSCALED
  size_128_unscaled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) chirp_start && size_log2 == 7 && !scaled);
  size_256_unscaled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) chirp_start && size_log2 == 8 && !scaled);
  size_512_unscaled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) chirp_start && size_log2 == 9 && !scaled);
  size_1024_unscaled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) chirp_start && size_log2 == 10 && !scaled);

  // EVERY PATTERN
  // Each point is hit once, at the chirp that brings the last unseen pattern of its size.
  size_128_every_pattern :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    new_pattern && size_log2 == 7 && distinct[0] == 127);
  size_256_every_pattern :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    new_pattern && size_log2 == 8 && distinct[1] == 255);
  size_512_every_pattern :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    new_pattern && size_log2 == 9 && distinct[2] == 511);
  size_1024_every_pattern :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    new_pattern && size_log2 == 10 && distinct[3] == 1023);

endmodule
