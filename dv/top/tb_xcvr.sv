module tb_xcvr;
  import sgr_pkg::*;
  import sgr_tb_pkg::*;

  localparam int unsigned N_LOG2 = 7;
  localparam int unsigned L_LOG2 = 5;
  localparam int unsigned WATCHDOG = 2_000_000;

  // DDM frame after the two TDM frames, M = 8, six transmitters on
  localparam int unsigned DDM_L_LOG2 = 6;
  localparam int unsigned DDM_BANDS_LOG2 = 3;
  localparam logic [NUM_TX-1:0] DDM_TX_ENABLE = 12'b0010_0110_1011;
  localparam int unsigned DDM_TX_BAND[NUM_TX] = '{0, 3, 7, 1, 4, 6, 2, 7, 5, 5, 4, 7};

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic [NUM_PORTS-1:0]                  tvalid;
  logic [NUM_PORTS-1:0][AXIS_DATA_W-1:0] tdata;
  logic [NUM_PORTS-1:0][AXIS_USER_W-1:0] tuser;
  logic [NUM_PORTS-1:0]                  tlast;

  string       out_dir = ".";
  sgr_scene    scene;
  int          beats_fd;
  longint unsigned cycle = 0;
  int unsigned frame_command = 0;
  int unsigned ports_done = 0;
  bit          ddm_frame = 1'b0;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "TEST FAILED watchdog after %0d cycles", cycle);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (tvalid[p]) begin
        $fwrite(beats_fd, "%0d %0d %02h %0d %032h\n", cycle, p, tuser[p], tlast[p], tdata[p]);
      end
    end
  end

  // Port 1 loses the tail of chirp 100, port 2 sends slot 7 on chirp 50, the last port sends five
  // beats too many on chirp 70 and lags the others by 300 cycles.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_xcvr
    sgr_xcvr_model #(
      .PORT(p),
      .SEED(3)
    ) u_xcvr (
      .clk_i          (clk),
      .m_axis_tvalid_o(tvalid[p]),
      .m_axis_tready_i(1'b1),
      .m_axis_tdata_o (tdata[p]),
      .m_axis_tuser_o (tuser[p]),
      .m_axis_tlast_o (tlast[p])
    );

    initial begin
      int unsigned seen = 0;
      u_xcvr.beat_interval = 3;
      u_xcvr.chirp_period = 500;
      if (p == 1 % NUM_PORTS) u_xcvr.drop_tail[u_xcvr.fault_key(0, 100)] = 10;
      if (p == 2 % NUM_PORTS) u_xcvr.slot_value[u_xcvr.fault_key(0, 50)] = 7;
      if (p == NUM_PORTS - 1) begin
        u_xcvr.extra_beats[u_xcvr.fault_key(0, 70)] = 5;
        u_xcvr.skew = 300;
      end
      forever begin
        wait (frame_command > seen);
        seen = frame_command;
        u_xcvr.scene = scene;
        u_xcvr.ddm = ddm_frame;
        u_xcvr.ddm_bands = DDM_BANDS_LOG2;
        u_xcvr.tx_enable = DDM_TX_ENABLE;
        u_xcvr.tx_band = DDM_TX_BAND;
        u_xcvr.send_frame(int'(seen) - 1, N_LOG2, ddm_frame ? DDM_L_LOG2 : L_LOG2);
        u_xcvr.skew = 0;
        ports_done++;
      end
    end
  end

  initial begin
    void'($value$plusargs("out=%s", out_dir));
    beats_fd = $fopen({out_dir, "/adc_beats.txt"}, "w");
    scene = new();
    begin
      string scene_path = "dv/tests/cases/three_targets.scene";
      void'($value$plusargs("scene=%s", scene_path));
      scene.load(scene_path);
    end
    repeat (10) @(negedge clk);
    for (int frame = 0; frame < 2; frame++) begin
      ports_done = 0;
      frame_command++;
      wait (ports_done == NUM_PORTS);
    end

    // DDM frame, recorded on its own
    $fclose(beats_fd);
    beats_fd = $fopen({out_dir, "/adc_beats_ddm.txt"}, "w");
    repeat (10) @(negedge clk);
    ddm_frame = 1'b1;
    ports_done = 0;
    frame_command++;
    wait (ports_done == NUM_PORTS);
    $fclose(beats_fd);
    $display("TEST PASSED (stream written, checked by the post step)");
    $finish;
  end

endmodule
