// Doppler completion counts, frame error flags and the published watermark per slot.
module sgr_doppler_watermark
  import sgr_pkg::*;
#(
  parameter  int unsigned NUM_BUFS = 3,
  localparam int unsigned BUF_W    = $clog2(NUM_BUFS)
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  frame_ctx_t [         1:0] ctx_i,
  // FRAME START
  input  logic                      frame_fire_i,
  input  logic                      frame_slot_i,
  input  logic       [NUM_BUFS-1:0] buf_slot_i,         // slot of each plane buffer's plane
  // WRITER COMPLETIONS
  input  logic                      done_slot_i,
  input  logic                      done_plane_i,
  input  logic                      done_row_i,
  input  logic                      done_err_i,
  input  logic                      clip_i,
  input  logic                      clip_slot_i,
  // FILL, COMPUTE AND BUFFER ERRORS
  input  logic                      fill_err_i,
  input  logic                      fill_format_err_i,
  input  logic       [   BUF_W-1:0] fill_err_buf_i,
  input  logic       [NUM_BUFS-1:0] cmp_ovf_i,
  input  logic       [NUM_BUFS-1:0] ecc_double_i,
  // WATERMARK
  output logic                      wm_valid_o,
  output logic                      wm_slot_o,
  output logic       [   RANGE_W:0] wm_count_o,
  // FRAME ERRORS
  output logic                      err_valid_o,
  output logic                      err_slot_o,
  output err_flags_t                err_flags_o
);

  `include "sgr_assert.svh"

  // SLOT COUNTS AND FLAGS
  logic       [1:0][RANGE_W:0] planes_done_q;
  logic       [1:0][RANGE_W:0] rows_done_q;
  logic       [1:0][RANGE_W:0] published_q;
  err_flags_t [1:0]            flags_q;
  logic       [1:0][RANGE_W:0] level;
  logic       [1:0][RANGE_W:0] planes_total;
  logic       [1:0]            ddm;
  logic       [1:0][RANGE_W:0] rows_level;
  logic       [1:0]            behind;
  logic                        publish;
  logic                        publish_slot;

  for (genvar s = 0; s < 2; s++) begin : g_slot
    logic start;

    assign start = frame_fire_i && (frame_slot_i == 1'(s));
    // A DDM write-back completes eight planes, and the count moves only when
    // their eight rows are in as well.
    assign ddm[s] = (ctx_i[s].prof.mimo == MIMO_DDM);
    assign rows_level[s] = ddm[s] ?
        (rows_done_q[s] & ~(RANGE_W + 1)'(DDM_RUN_PLANES - 1)) : rows_done_q[s];
    assign level[s] = (planes_done_q[s] < rows_level[s]) ? planes_done_q[s] : rows_level[s];
    assign planes_total[s] = (RANGE_W + 1)'(1) << ctx_i[s].prof.n_log2;
    assign behind[s] = (level[s] != published_q[s]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        planes_done_q[s] <= '0;
        rows_done_q[s]   <= '0;
        published_q[s]   <= '0;
        flags_q[s]       <= '0;
      end else if (start) begin
        planes_done_q[s] <= '0;
        rows_done_q[s]   <= '0;
        published_q[s]   <= '0;
        flags_q[s]       <= '0;
      end else begin
        if (done_plane_i && (done_slot_i == 1'(s))) begin
          planes_done_q[s] <= planes_done_q[s] + (ddm[s] ? (RANGE_W + 1)'(DDM_RUN_PLANES) :
              (RANGE_W + 1)'(1));
        end
        if (done_row_i && (done_slot_i == 1'(s))) begin
          rows_done_q[s] <= rows_done_q[s] + 1'b1;
        end
        if (publish && (publish_slot == 1'(s))) begin
          published_q[s] <= level[s];
        end
        if ((done_err_i && (done_slot_i == 1'(s))) ||
            (fill_err_i && (buf_slot_i[fill_err_buf_i] == 1'(s)))) begin
          flags_q[s].axi_error <= 1'b1;
        end
        if (fill_format_err_i && (buf_slot_i[fill_err_buf_i] == 1'(s))) begin
          flags_q[s].cube_format <= 1'b1;
        end
        if (clip_i && (clip_slot_i == 1'(s))) begin
          flags_q[s].doppler_overflow <= 1'b1;
        end
        for (int b = 0; b < NUM_BUFS; b++) begin
          if (cmp_ovf_i[b] && (buf_slot_i[b] == 1'(s))) begin
            flags_q[s].doppler_overflow <= 1'b1;
          end
          if (ecc_double_i[b] && (buf_slot_i[b] == 1'(s))) begin
            flags_q[s].ecc_double <= 1'b1;
          end
        end
      end
    end

    `SGR_ASSERT(no_start_while_behind, start |-> !behind[s])
    `SGR_ASSERT(ddm_run_complete,
                ddm[s] && done_plane_i && done_slot_i == 1'(s) |-> planes_done_q[s][$clog2(
                    DDM_RUN_PLANES
                )-1:0] == '0)
  end

  // PUBLISH
  // The writer reports one slot per cycle and a slot is published in the
  // cycle after its count moves, so at most one slot is behind at a time.
  assign publish      = |behind;
  assign publish_slot = behind[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wm_valid_o  <= 1'b0;
      wm_slot_o   <= 1'b0;
      wm_count_o  <= '0;
      err_valid_o <= 1'b0;
      err_slot_o  <= 1'b0;
      err_flags_o <= '0;
    end else begin
      wm_valid_o  <= publish;
      err_valid_o <= 1'b0;
      if (publish) begin
        wm_slot_o <= publish_slot;
        wm_count_o <= level[publish_slot];
        err_slot_o <= publish_slot;
        err_flags_o <= flags_q[publish_slot];
        err_valid_o <= (level[publish_slot] == planes_total[publish_slot]) &&
            (flags_q[publish_slot] != '0);
      end
    end
  end

  // CHECKS
  `SGR_ASSERT_KNOWN(wm_valid_known, wm_valid_o)
  `SGR_ASSERT(watermark_rises, wm_valid_o |-> wm_count_o != '0)
  `SGR_ASSERT(watermark_monotonic, publish |-> level[publish_slot] > published_q[publish_slot])
  `SGR_ASSERT(watermark_not_above_n, publish |-> level[publish_slot] <= planes_total[publish_slot])
  `SGR_ASSERT(one_slot_behind, $onehot0(behind))
  `SGR_ASSERT(ddm_moves_by_run, publish && ddm[publish_slot] |-> level[publish_slot][$clog2
                                (DDM_RUN_PLANES)-1:0] == '0)
  `SGR_ASSERT(done_in_frame,
              done_plane_i |-> planes_done_q[done_slot_i] < planes_total[done_slot_i])
  `SGR_ASSERT(row_in_frame, done_row_i |-> rows_done_q[done_slot_i] < planes_total[done_slot_i])

endmodule
