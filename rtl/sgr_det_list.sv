// Detection list FIFO with per-frame depth limit.
module sgr_det_list
  import sgr_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  // FROM CFAR
  input  logic       in_valid_i,
  output logic       in_ready_o,
  input  det_beat_t  in_i,
  // TO THE ANGLE ENGINE
  output logic       out_valid_o,
  input  logic       out_ready_i,
  output det_beat_t  out_o
);

  `include "sgr_assert.svh"

  localparam int unsigned DEPTH = LIST_DEPTH;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned BEAT_W = $bits(det_beat_t);
  localparam int unsigned OUT_DEPTH = 4;

  // INPUT SIDE
  logic             in_fire;
  logic             in_entry;
  logic             in_keep;
  logic             in_store;
  logic [LIST_W-1:0] kept_d, kept_q;  // entries kept in the current frame
  logic [15:0]      dropped_d, dropped_q;
  det_beat_t        store_beat;

  // RAM POINTERS
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [PTR_W:0]   ram_count_q;
  logic             ram_full;
  logic             rd_issue;
  logic             rd_pending_q;
  logic [BEAT_W-1:0] rd_data;

  // OUTPUT BUFFER
  logic             buf_in_ready;
  logic [$clog2(OUT_DEPTH+1)-1:0] buf_count;
  logic [BEAT_W-1:0] buf_out_data;

  assign in_entry = (in_i.kind == TOKEN_ENTRY);
  assign in_keep  = (kept_q < LIST_W'(LIST_DEPTH));
  assign in_store = !in_entry || in_keep;
  assign ram_full = (ram_count_q == (PTR_W + 1)'(DEPTH));

  // Overflowing entries are taken and counted, so CFAR stalls only on a full RAM.
  assign in_ready_o = !in_store || !ram_full;
  assign in_fire    = in_valid_i && in_ready_o;

  always_comb begin
    store_beat = in_i;
    if (in_i.kind == TOKEN_END) begin
      store_beat.dropped = dropped_q;
    end else begin
      store_beat.dropped = '0;
    end
  end

  // FRAME COUNTS
  always_comb begin
    kept_d    = kept_q;
    dropped_d = dropped_q;
    if (in_fire) begin
      unique case (in_i.kind)
        TOKEN_START: begin
          kept_d    = '0;
          dropped_d = '0;
        end
        TOKEN_ENTRY: begin
          if (in_keep) begin
            kept_d = kept_q + 1'b1;
          end else if (dropped_q != 16'hFFFF) begin
            dropped_d = dropped_q + 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q    <= '0;
      dropped_q <= '0;
    end else begin
      kept_q    <= kept_d;
      dropped_q <= dropped_d;
    end
  end

  // RAM
  // Reads are issued only while the output buffer has room for every read in flight.
  assign rd_issue = (ram_count_q != '0)
                 && ((32'(buf_count) + 32'(rd_pending_q)) < (OUT_DEPTH - 1));

  sgr_ram_1r1w #(
    .WIDTH(BEAT_W),
    .DEPTH(DEPTH)
  ) u_ram (
    .clk_i    (clk_i),
    .rd_en_i  (rd_issue),
    .rd_addr_i(rd_ptr_q),
    .rd_data_o(rd_data),
    .wr_en_i  (in_fire && in_store),
    .wr_addr_i(wr_ptr_q),
    .wr_data_i(store_beat)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      ram_count_q  <= '0;
      rd_pending_q <= 1'b0;
    end else begin
      if (in_fire && in_store) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (rd_issue) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      ram_count_q  <= ram_count_q + (PTR_W + 1)'(in_fire && in_store) - (PTR_W + 1)'(rd_issue);
      rd_pending_q <= rd_issue;
    end
  end

  // OUTPUT BUFFER
  sgr_fifo #(
    .WIDTH(BEAT_W),
    .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (rd_pending_q),
    .in_ready_o (buf_in_ready),
    .in_data_i  (rd_data),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (buf_out_data),
    .count_o    (buf_count)
  );

  assign out_o = det_beat_t'(buf_out_data);

  // ASSERTIONS
  `SGR_ASSERT_INIT(depth_power_of_two, (DEPTH & (DEPTH - 1)) == 0)
  `SGR_ASSERT(read_lands_in_buffer, rd_pending_q |-> buf_in_ready)
  `SGR_ASSERT(no_ram_overflow, (in_fire && in_store) |-> (!ram_full || rd_issue))
  `SGR_ASSERT(kept_within_depth, kept_q <= LIST_W'(LIST_DEPTH))
  `SGR_ASSERT(input_stable, (in_valid_i && !in_ready_o) |=> (in_valid_i && $stable(in_i)))
  `SGR_ASSERT(output_stable, (out_valid_o && !out_ready_i) |=> (out_valid_o && $stable(out_o)))

endmodule
