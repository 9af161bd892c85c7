module sgr_xcvr_model
  import sgr_pkg::*;
  import sgr_tb_pkg::*;
#(
  parameter int unsigned PORT = 0,
  parameter int unsigned SEED = 1
) (
  input  logic                   clk_i,
  output logic                   m_axis_tvalid_o,
  input  logic                   m_axis_tready_i,
  output logic [AXIS_DATA_W-1:0] m_axis_tdata_o,
  output logic [AXIS_USER_W-1:0] m_axis_tuser_o,
  output logic                   m_axis_tlast_o
);

  localparam int unsigned CHANNELS = 4;
  localparam int unsigned FAULT_KEY = 4096;  // frame * FAULT_KEY + chirp

  sgr_scene scene;
  sgr_random rng;
  sgr_random stall_rng;
  sgr_chirp_terms terms[CHANNELS];

  // TIMING
  int unsigned beat_interval = 1;  // cycles from one beat to the next
  int unsigned chirp_period = 0;  // cycles from one chirp start to the next, 0 for back to back
  int unsigned skew = 0;  // extra cycles before this port starts a frame
  bit tail_idle = 1'b1;  // idle to the end of the last chirp's period before the frame ends
  int unsigned stall_percent = 0;  // beats followed by a random stall
  int unsigned stall_max = 0;  // longest stall in cycles

  // DOPPLER-DIVISION MIMO
  bit                ddm = 1'b0;  // every enabled transmitter on in every chirp, slot 0
  int unsigned       ddm_bands = 0;  // log2 of the band count M
  logic [NUM_TX-1:0] tx_enable = '0;
  int unsigned       tx_band [NUM_TX];

  // FAULTS
  int unsigned drop_tail[int];  // beats left off the end of the chirp, TLAST with them
  bit drop_tlast[int];  // all beats sent, TLAST low
  int unsigned slot_value[int];  // transmit slot sent instead of the expected one
  int unsigned extra_beats[int];  // beats after TLAST without a chirp start
  bit no_frame_start[int];
  bit restart[int];  // frame-start bit on this chirp start, as if the next frame began early

  // COUNTERS
  int unsigned beats_sent = 0;
  int unsigned beats_lost = 0;  // sent while TREADY was low
  int unsigned saturated = 0;
  bit busy = 1'b0;

  initial begin
    m_axis_tvalid_o = 1'b0;
    m_axis_tdata_o = '0;
    m_axis_tuser_o = '0;
    m_axis_tlast_o = 1'b0;
    rng = new(64'(SEED) * 64'd131 + 64'(PORT));
    stall_rng = new(64'(SEED) * 64'd977 + 64'(PORT) + 64'd7);
    foreach (terms[j]) terms[j] = new();
  end

  always @(posedge clk_i) begin
    if (m_axis_tvalid_o) begin
      beats_sent++;
      if (!m_axis_tready_i) beats_lost++;
    end
  end

  function automatic int fault_key(int frame, int chirp);
    return frame * FAULT_KEY + chirp;
  endfunction

  function automatic void clear_faults();
    drop_tail.delete();
    drop_tlast.delete();
    slot_value.delete();
    extra_beats.delete();
    no_frame_start.delete();
    restart.delete();
  endfunction

  function automatic logic [AXIS_DATA_W-1:0] beat_data(
      int frame, int unsigned chirp, int unsigned k, int unsigned n_log2, int unsigned l_log2);
    logic [AXIS_DATA_W-1:0] data;
    for (int unsigned j = 0; j < CHANNELS; j++) begin
      real re;
      real im;
      logic [15:0] sample_i;
      logic [15:0] sample_q;
      scene.signal(frame, PORT, CHANNELS * PORT + j, chirp, k, n_log2, l_log2, terms[j], re, im);
      sample_i = quantize(re + scene.noise * rng.gauss());
      sample_q = quantize(im + scene.noise * rng.gauss());
      if (sample_i == 16'h8000 || sample_i == 16'h7fff || sample_q == 16'h8000 ||
          sample_q == 16'h7fff) begin
        saturated++;
      end
      data[32*j+:32] = {sample_q, sample_i};
    end
    return data;
  endfunction

  task automatic idle(int unsigned cycles);
    m_axis_tvalid_o = 1'b0;
    m_axis_tuser_o  = '0;
    m_axis_tlast_o  = 1'b0;
    repeat (cycles) @(negedge clk_i);
  endtask

  // A single beat for one cycle, for the cycles right after a reset
  task automatic send_beat(logic [AXIS_USER_W-1:0] user, logic last, logic [AXIS_DATA_W-1:0] data);
    if (clk_i) @(negedge clk_i);
    m_axis_tvalid_o = 1'b1;
    m_axis_tdata_o  = data;
    m_axis_tuser_o  = user;
    m_axis_tlast_o  = last;
    @(negedge clk_i);
    idle(0);
  endtask

  // One frame of chirps, or its first chirps when chirps is given. Returns on a falling edge.
  task automatic send_frame(int frame, int unsigned n_log2, int unsigned l_log2, int chirps = -1);
    int unsigned n = 1 << n_log2;
    int unsigned total = (chirps >= 0) ? chirps : ddm ? (1 << l_log2) : (NUM_TX << l_log2);
    if (scene == null) $fatal(1, "TEST FAILED transceiver %0d has no scene", PORT);
    busy = 1'b1;
    foreach (terms[j]) begin
      terms[j].ddm = ddm;
      terms[j].bands_log2 = ddm_bands;
      terms[j].tx_enable = tx_enable;
      terms[j].tx_band = tx_band;
    end
    if (clk_i) @(negedge clk_i);
    repeat (skew) @(negedge clk_i);

    for (int unsigned c = 0; c < total; c++) begin
      int key = fault_key(frame, c);
      int unsigned sent = drop_tail.exists(key) ? n - drop_tail[key] : n;
      int unsigned extra = extra_beats.exists(key) ? extra_beats[key] : 0;
      int unsigned slot = slot_value.exists(key) ? slot_value[key] : ddm ? 0 : c % NUM_TX;
      int unsigned elapsed = 0;

      for (int unsigned j = 0; j < CHANNELS; j++) begin
        scene.chirp_terms(frame, CHANNELS * PORT + j, c, terms[j]);
      end
      for (int unsigned k = 0; k < sent + extra; k++) begin
        logic [AXIS_USER_W-1:0] user = '0;
        if (k == 0) begin
          user[TUSER_CHIRP_BIT] = 1'b1;
          user[TUSER_FRAME_BIT] = ((c == 0) && !no_frame_start.exists(fault_key(frame, 0))) ||
              restart.exists(key);
          user[TUSER_TX_LSB+:TX_W] = TX_W'(slot);
        end
        m_axis_tvalid_o = 1'b1;
        m_axis_tdata_o  = beat_data(frame, c, (k < n) ? k : n - 1, n_log2, l_log2);
        m_axis_tuser_o  = user;
        m_axis_tlast_o  = (k == n - 1) && !drop_tlast.exists(key);
        @(negedge clk_i);
        elapsed++;
        if (beat_interval > 1) begin
          idle(beat_interval - 1);
          elapsed += beat_interval - 1;
        end

        // Stalls lengthen the chirp on this port alone and never move the next chirp start
        // while the chirp still ends inside its period.
        if (stall_percent != 0 && stall_rng.below(100) < stall_percent) begin
          automatic int unsigned stall = 1 + stall_rng.below(stall_max);
          idle(stall);
          elapsed += stall;
        end
      end
      if (chirp_period > elapsed && (tail_idle || c + 1 < total)) idle(chirp_period - elapsed);
      else idle(0);
    end
    busy = 1'b0;
  endtask

endmodule
