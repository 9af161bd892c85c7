// Chirp and frame framing of one sample port.
`include "sgr_assert.svh"

module sgr_ingress_port
  import sgr_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  // REGISTERED BEAT
  input logic beat_valid_i,
  input logic beat_frame_i,
  input logic beat_chirp_i,
  input logic [TX_W-1:0] beat_tx_i,
  input logic beat_last_i,
  // FRAME ENTERED ON A FRAME-START BEAT
  input logic enter_granted_i,
  input logic enter_slot_i,
  input logic enter_half_i,
  // FRAME RECORDS BY SLOT
  input logic [1:0][FRAME_W-1:0] rec_frame_i,
  input logic [1:0][NLOG2_W-1:0] rec_n_log2_i,
  input logic [1:0][CHIRP_W-1:0] rec_last_chirp_i,
  input logic [1:0] rec_ddm_i,  // one chirp per loop, all in slot 0
  input logic [1:0][15:0] rec_timeout_i,
  input logic [1:0] abort_i,  // slot aborted in this cycle
  input logic gone_i,  // the port's frame has lost its slot to a later frame
  // BANKS OF THIS PORT
  input logic [1:0] bank_free_i,  // can take a new chirp
  input logic [1:0] bank_busy_i,  // not yet released
  // CHIRP BUFFER WRITE
  output logic write_o,
  output logic write_half_o,
  output logic [RANGE_W-1:0] write_addr_o,
  // CHIRP OPEN
  output logic open_o,
  output logic open_half_o,
  output chirp_desc_t open_desc_o,
  // CHIRP CLOSE
  output logic close_o,
  output logic close_half_o,
  output logic [RANGE_W:0] close_count_o,
  output logic close_short_o,
  // LATE CHIRP_LONG FLAG FOR A HALF
  output logic late_o,
  output logic late_half_o,
  // FRAME EVENTS
  output logic enter_o,
  output logic done_o,  // all chirps of the frame received
  output logic done_slot_o,
  output logic start_abort_o,  // frame start inside an open frame
  output logic overflow_o,  // chirp start into an unreleased bank
  output logic overflow_slot_o,
  // DROPPED BEATS AND EXCESS CHIRPS
  output logic stray_o,  // data beat outside a chirp, dropped
  output logic stray_done_o,  // the same after the port's last chirp
  output logic excess_o,  // chirp start after the port's last chirp
  // STATE
  output logic slot_o,
  output logic half_o
);

  typedef enum logic [1:0] {
    PortWait   = 2'd0,
    PortActive = 2'd1,
    PortDone   = 2'd2
  } port_state_e;

  port_state_e state_q, state_d;
  logic slot_q, slot_d;
  logic half_q, half_d;  // half of the next chirp
  logic open_q, open_d;
  logic open_half_q, open_half_d;
  logic last_half_q, last_half_d;  // half of the last closed chirp
  logic [RANGE_W:0] count_q, count_d;
  logic [CHIRP_W-1:0] chirp_q, chirp_d;
  logic [LOOP_W-1:0] loop_q, loop_d;
  logic [TX_W-1:0] tx_q, tx_d;
  logic [15:0] idle_q, idle_d;
  logic long_q, long_d;  // chirp_long waiting for the next chirp
  logic excess_q, excess_d;  // inside an excess chirp

  logic               start_beat;
  logic               data_beat;
  logic [NLOG2_W-1:0] n_log2;
  logic [  RANGE_W:0] n_beats;
  logic [CHIRP_W-1:0] last_chirp;
  logic               ddm;
  logic [       15:0] timeout;
  logic               killed;
  logic               timed_out;
  logic               frame_slot;
  logic               frame_granted;

  assign start_beat = beat_valid_i && (beat_frame_i || beat_chirp_i);
  assign data_beat = beat_valid_i && !start_beat;
  assign n_log2 = rec_n_log2_i[slot_q];
  assign n_beats = (RANGE_W + 1)'(1) << n_log2;
  assign last_chirp = rec_last_chirp_i[slot_q];
  assign ddm = rec_ddm_i[slot_q];
  assign timeout = rec_timeout_i[slot_q];
  assign timed_out = !beat_valid_i && timeout != '0 && idle_q == timeout;

  // ABORT
  // A frame start aborts the frame unless it closes the last chirp of it.
  // start_abort_o and overflow_o must not depend on abort_i, because abort_i
  // is built from them.
  assign start_abort_o = beat_valid_i && beat_frame_i && state_q == PortActive &&
      !(open_q && chirp_q == last_chirp);
  // An abort names a slot. A port still with a frame whose slot was granted
  // again is not in the aborted frame, and keeps counting its late beats.
  assign killed = state_q != PortWait && !gone_i && abort_i[slot_q];
  assign frame_slot = beat_frame_i ? enter_slot_i : slot_q;
  assign frame_granted = beat_frame_i ? enter_granted_i : (state_q == PortActive);
  assign overflow_slot_o = frame_slot;

  always_comb begin
    overflow_o = 1'b0;
    if (start_beat && frame_granted && !bank_free_i[beat_frame_i?enter_half_i : half_q]) begin
      if (beat_frame_i) begin
        overflow_o = 1'b1;
      end else if (!(open_q && chirp_q == last_chirp)) begin
        overflow_o = 1'b1;
      end
    end
  end

  // FRAMING
  always_comb begin
    state_d = state_q;
    slot_d = slot_q;
    half_d = half_q;
    open_d = open_q;
    open_half_d = open_half_q;
    last_half_d = last_half_q;
    count_d = count_q;
    chirp_d = chirp_q;
    loop_d = loop_q;
    tx_d = tx_q;
    idle_d = (open_q && !beat_valid_i) ? idle_q + 16'd1 : '0;
    long_d = long_q;
    excess_d = excess_q;

    write_o = 1'b0;
    write_half_o = open_half_q;
    write_addr_o = count_q[RANGE_W-1:0];
    open_o = 1'b0;
    open_half_o = half_q;
    open_desc_o = '0;
    close_o = 1'b0;
    close_half_o = open_half_q;
    close_count_o = count_q;
    close_short_o = 1'b0;
    late_o = 1'b0;
    late_half_o = last_half_q;
    enter_o = 1'b0;
    done_o = 1'b0;
    done_slot_o = slot_q;

    // Close an open chirp short on a start beat or a timeout
    if (state_q == PortActive && open_q && !killed && (start_beat || timed_out)) begin
      close_o = 1'b1;
      close_short_o = 1'b1;
      open_d = 1'b0;
      last_half_d = open_half_q;
      chirp_d = chirp_q + 1'b1;
      if (ddm || tx_q == TX_W'(NUM_TX - 1)) begin
        tx_d   = '0;
        loop_d = loop_q + 1'b1;
      end else begin
        tx_d = tx_q + 1'b1;
      end
      if (chirp_q == last_chirp) begin
        done_o   = 1'b1;
        state_d  = PortDone;
        excess_d = 1'b0;
      end
    end else if (killed) begin
      state_d = PortWait;
      open_d  = 1'b0;
    end

    // Enter a new frame
    if (beat_valid_i && beat_frame_i) begin
      enter_o = 1'b1;
      state_d = (enter_granted_i && !abort_i[enter_slot_i]) ? PortActive : PortWait;
      slot_d = enter_slot_i;
      half_d = enter_half_i;
      open_d = 1'b0;
      chirp_d = '0;
      loop_d = '0;
      tx_d = '0;
      long_d = 1'b0;
      excess_d = 1'b0;
    end

    // Chirp start
    if (start_beat && state_d == PortActive && !open_d) begin
      if (overflow_o) begin
        state_d = PortWait;
      end else begin
        open_o = 1'b1;
        open_half_o = half_d;
        open_desc_o.frame = rec_frame_i[slot_d];
        open_desc_o.slot = slot_d;
        open_desc_o.chirp = chirp_d;
        open_desc_o.loop = loop_d;
        open_desc_o.tx = tx_d;
        open_desc_o.n_log2 = rec_n_log2_i[slot_d];
        open_desc_o.last_chirp = chirp_d == rec_last_chirp_i[slot_d];
        open_desc_o.err.slot_error = beat_tx_i != tx_d;
        open_desc_o.err.chirp_long = long_d;
        long_d = 1'b0;
        open_d = 1'b1;
        open_half_d = half_d;
        half_d = !half_d;
        write_o = 1'b1;
        write_half_o = open_half_d;
        write_addr_o = '0;
        count_d = (RANGE_W + 1)'(1);
        if (beat_last_i) begin
          close_o = 1'b1;
          close_half_o = open_half_d;
          close_count_o = count_d;
          close_short_o = 1'b1;
          open_d = 1'b0;
          last_half_d = open_half_d;
          if (open_desc_o.last_chirp) begin
            done_o = 1'b1;
            done_slot_o = slot_d;
            state_d = PortDone;
          end
          chirp_d = chirp_d + 1'b1;
          if (rec_ddm_i[slot_d] || tx_d == TX_W'(NUM_TX - 1)) begin
            tx_d   = '0;
            loop_d = loop_d + 1'b1;
          end else begin
            tx_d = tx_d + 1'b1;
          end
        end
      end
    end else if (start_beat && state_d == PortDone) begin
      excess_d = 1'b1;
    end

    // Data beat
    if (data_beat && !killed) begin
      if (state_q == PortActive && open_q) begin
        write_o = 1'b1;
        count_d = count_q + 1'b1;
        if (count_d == n_beats || beat_last_i) begin
          close_o = 1'b1;
          close_count_o = count_d;
          close_short_o = count_d != n_beats;
          open_d = 1'b0;
          last_half_d = open_half_q;
          chirp_d = chirp_q + 1'b1;
          if (ddm || tx_q == TX_W'(NUM_TX - 1)) begin
            tx_d   = '0;
            loop_d = loop_q + 1'b1;
          end else begin
            tx_d = tx_q + 1'b1;
          end
          if (chirp_q == last_chirp) begin
            done_o   = 1'b1;
            state_d  = PortDone;
            excess_d = 1'b0;
          end
        end
      end else if (state_q == PortActive || (state_q == PortDone && !excess_q)) begin
        if (bank_busy_i[last_half_q]) begin
          late_o = 1'b1;
        end else begin
          long_d = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PortWait;
      slot_q <= 1'b0;
      half_q <= 1'b0;
      open_q <= 1'b0;
      open_half_q <= 1'b0;
      last_half_q <= 1'b0;
      count_q <= '0;
      chirp_q <= '0;
      loop_q <= '0;
      tx_q <= '0;
      idle_q <= '0;
      long_q <= 1'b0;
      excess_q <= 1'b0;
    end else begin
      state_q <= state_d;
      slot_q <= slot_d;
      half_q <= half_d;
      open_q <= open_d;
      open_half_q <= open_half_d;
      last_half_q <= last_half_d;
      count_q <= count_d;
      chirp_q <= chirp_d;
      loop_q <= loop_d;
      tx_q <= tx_d;
      idle_q <= idle_d;
      long_q <= long_d;
      excess_q <= excess_d;
    end
  end

  assign stray_o = data_beat && !killed && !(state_q == PortActive && open_q) &&
      (state_q == PortActive || (state_q == PortDone && !excess_q));
  assign stray_done_o = stray_o && state_q == PortDone;
  assign excess_o = start_beat && !beat_frame_i && state_d == PortDone;
  assign slot_o = slot_q;
  assign half_o = half_q;

  // CHECKS
  `SGR_ASSERT(open_only_when_active, open_q |-> state_q == PortActive)
  `SGR_ASSERT(gone_only_when_done, gone_i |-> state_q != PortActive)
  `SGR_COVER(abort_passes_gone_port, gone_i && state_q == PortDone && abort_i[slot_q])
  `SGR_ASSERT(count_below_n, open_q |-> count_q < n_beats)
  `SGR_ASSERT(write_into_owned_bank, write_o |-> bank_busy_i[write_half_o] || open_o)
  `SGR_ASSERT(open_into_free_bank, open_o |-> bank_free_i[open_half_o])

endmodule
