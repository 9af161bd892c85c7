// Per-slot write counts, live frames, completion, aborts and error flags of the cube writer.
`include "sgr_assert.svh"

module sgr_cube_writer_frames
  import sgr_pkg::*;
#(
  parameter  int unsigned MAX_OUT = 32,                  // bursts accepted and not yet done
  localparam int unsigned OUT_W   = $clog2(MAX_OUT) + 1
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  // BURSTS
  input  logic                              req_accept_i,
  input  logic                              req_slot_i,
  input  logic                              req_hold_i,
  input  logic                              frame_issued_i,      // last burst of a frame
  input  logic                              wr_done_i,
  input  logic                              wr_err_i,
  output logic       [OUT_W:0]              out_total_o,
  // ERROR SOURCES
  input  logic                              in_take_i,
  input  logic                              in_slot_i,
  input  err_flags_t                        in_err_i,
  input  logic                              block_write_i,
  input  logic                              block_slot_i,
  input  logic                              block_clip_i,
  input  logic                              block_double_i,
  input  logic                              tile_double_i,
  input  logic                              tile_double_slot_i,
  // GRANTS AND ABORTS
  input  logic       [    1:0][FRAME_W-1:0] slot_frame_i,        // frame of each slot's context
  input  logic                              grant_i,
  input  logic                              grant_slot_i,
  input  logic                              abort_i,
  input  logic                              abort_slot_i,
  output logic       [    1:0][FRAME_W-1:0] live_frame_o,
  output logic       [    1:0]              live_aborted_o,
  // COMPLETION
  output logic                              front_done_o,
  output logic                              front_done_slot_o,
  output logic                              abort_done_o,
  output logic                              abort_done_slot_o,
  output logic                              err_valid_o,
  output logic                              err_slot_o,
  output err_flags_t                        err_flags_o
);

  // OUTSTANDING WRITES PER SLOT
  // Bursts complete in order and a slot is reused only after its writes
  // are done, so every done belongs to the older slot with writes out.
  logic [1:0][OUT_W-1:0] out_q, out_d;
  logic older_slot_q, older_slot_d;
  logic done_slot;

  assign out_total_o = (OUT_W + 1)'(out_q[0]) + (OUT_W + 1)'(out_q[1]);
  assign done_slot   = (out_q[0] != '0 && out_q[1] != '0) ? older_slot_q : (out_q[0] == '0);

  always_comb begin
    out_d = out_q;
    older_slot_d = older_slot_q;
    if (req_accept_i) begin
      out_d[req_slot_i] = out_d[req_slot_i] + 1'b1;
      if (out_q[req_slot_i] == '0) begin
        older_slot_d = !req_slot_i;
      end
    end
    if (wr_done_i) begin
      out_d[done_slot] = out_d[done_slot] - 1'b1;
    end
  end

  // FRAME COMPLETION AND ERRORS
  logic       [1:0] issued_q;  // every burst of the frame accepted
  err_flags_t [1:0] err_q;
  logic       [1:0] abort_pend_q;
  logic       [1:0] abort_pend_d;
  logic             front_now;
  logic             front_slot;
  logic             abort_done_now;
  logic             abort_done_slot;
  logic             abort_blocked;

  assign front_now = (issued_q[0] && out_q[0] == '0) || (issued_q[1] && out_q[1] == '0);
  assign front_slot = !(issued_q[0] && out_q[0] == '0);
  assign abort_done_slot = !abort_pend_q[0];
  assign abort_blocked = req_hold_i && req_slot_i == abort_done_slot;
  assign abort_done_now = abort_pend_q[abort_done_slot] && out_q[abort_done_slot] == '0 &&
      !abort_blocked;

  always_comb begin
    abort_pend_d = abort_pend_q;
    if (abort_done_now) begin
      abort_pend_d[abort_done_slot] = 1'b0;
    end
    if (abort_i) begin
      abort_pend_d[abort_slot_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
      older_slot_q <= 1'b0;
      issued_q <= '0;
      err_q <= '0;
      abort_pend_q <= '0;
      front_done_o <= 1'b0;
      front_done_slot_o <= 1'b0;
      abort_done_o <= 1'b0;
      abort_done_slot_o <= 1'b0;
      err_valid_o <= 1'b0;
      err_slot_o <= 1'b0;
      err_flags_o <= '0;
    end else begin
      out_q <= out_d;
      older_slot_q <= older_slot_d;
      abort_pend_q <= abort_pend_d;

      if (in_take_i) begin
        err_q[in_slot_i] <= err_q[in_slot_i] | in_err_i;
      end
      if (block_write_i && block_clip_i) begin
        err_q[block_slot_i].range_overflow <= 1'b1;
      end
      if (block_write_i && block_double_i) begin
        err_q[block_slot_i].ecc_double <= 1'b1;
      end
      if (wr_done_i && wr_err_i) begin
        err_q[done_slot].axi_error <= 1'b1;
      end
      if (tile_double_i) begin
        err_q[tile_double_slot_i].ecc_double <= 1'b1;
      end
      if (frame_issued_i) begin
        issued_q[req_slot_i] <= 1'b1;
      end

      front_done_o <= front_now;
      front_done_slot_o <= front_slot;
      err_valid_o <= front_now;
      err_slot_o <= front_slot;
      err_flags_o <= err_q[front_slot];
      if (front_now) begin
        issued_q[front_slot] <= 1'b0;
        err_q[front_slot] <= '0;
      end

      abort_done_o <= abort_done_now;
      abort_done_slot_o <= abort_done_slot;
      if (abort_done_now) begin
        err_q[abort_done_slot] <= '0;
      end

      if (abort_i) begin
        issued_q[abort_slot_i] <= 1'b0;
      end
    end
  end

  // LIVE FRAME PER SLOT
  // The frame of a slot's context counts as aborted from its abort up to the
  // slot's next grant, which also brings the next frame's context. Chirps of
  // an aborted frame keep coming from the range path after the slot has gone
  // free, and after it has been granted again they no longer match its frame.
  logic [1:0][FRAME_W-1:0] live_frame_q;
  logic [1:0]              live_aborted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_frame_q   <= '0;
      live_aborted_q <= '0;
    end else begin
      live_frame_q <= slot_frame_i;
      if (grant_i) begin
        live_aborted_q[grant_slot_i] <= 1'b0;
      end
      if (abort_i) begin
        live_aborted_q[abort_slot_i] <= 1'b1;
      end
    end
  end

  assign live_frame_o   = live_frame_q;
  assign live_aborted_o = live_aborted_q;

  // CHECKS
  `SGR_ASSERT(done_only_outstanding, wr_done_i |-> out_q != '0)
  `SGR_ASSERT(outstanding_bounded, out_total_o <= (OUT_W + 1)'(MAX_OUT))
  `SGR_ASSERT(frame_issued_on_accept, frame_issued_i |-> req_accept_i)
  `SGR_ASSERT(grant_apart_from_abort, grant_i && abort_i |-> grant_slot_i != abort_slot_i)

endmodule
