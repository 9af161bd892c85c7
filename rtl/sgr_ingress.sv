// Sample ingress, chirp framer and chirp buffer.
module sgr_ingress
  import sgr_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  // SAMPLE PORTS
  input  logic [NUM_PORTS-1:0]                   s_axis_tvalid_i,
  output logic [NUM_PORTS-1:0]                   s_axis_tready_o,
  input  logic [NUM_PORTS-1:0][AXIS_DATA_W-1:0]  s_axis_tdata_i,
  input  logic [NUM_PORTS-1:0][AXIS_USER_W-1:0]  s_axis_tuser_i,
  input  logic [NUM_PORTS-1:0]                   s_axis_tlast_i,
  // FRAME START, ANSWERED IN THE SAME CYCLE
  output logic                                   frame_start_o,
  input  logic                                   frame_grant_i,
  input  logic                                   frame_slot_i,
  input  logic [FRAME_W-1:0]                     frame_num_i,
  input  profile_t                               frame_prof_i,
  // FRAME ABORT
  output logic                                   frame_abort_o,
  output logic                                   frame_abort_slot_o,
  output logic [FRAME_W-1:0]                     frame_abort_num_o,
  // FRAME RECEIVED, WITH ITS SATURATION COUNT
  output logic                                   frame_end_o,
  output logic                                   frame_end_slot_o,
  output logic [31:0]                            frame_end_sat_o,
  // CHANNEL-PAIR STREAM
  output logic                                   beat_valid_o,
  input  logic                                   beat_ready_i,
  output pair_beat_t                             beat_o,
  // STATUS
  output logic [NUM_RX-1:0][15:0]                sat_count_o,
  output logic                                   busy_o
);

  assign s_axis_tready_o = '0;
  assign frame_start_o = '0;
  assign frame_abort_o = '0;
  assign frame_abort_slot_o = '0;
  assign frame_abort_num_o = '0;
  assign frame_end_o = '0;
  assign frame_end_slot_o = '0;
  assign frame_end_sat_o = '0;
  assign beat_valid_o = '0;
  assign beat_o = '0;
  assign sat_count_o = '0;
  assign busy_o = '0;

endmodule
