// Calibration and grid mapping of a snapshot, one channel per cycle in ascending order.
`include "sgr_assert.svh"

module sgr_angle_scatter
  import sgr_pkg::*;
#(
  localparam int unsigned HALF_BEATS = SNAP_SAMPLES * 4 / (AXI_DATA_W / 8),
  localparam int unsigned SNAP_ADDR_W = $clog2(HALF_BEATS) + 1,
  localparam int unsigned GRID_ADDR_W = 9  // row pair and column
) (
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  input  frame_ctx_t [            1:0]                 ctx_i,
  // SNAPSHOTS
  input  logic       [            1:0]                 snap_full_i,
  input  logic       [            1:0]                 snap_slot_i,
  input  logic       [            1:0][DDM_BAND_W-1:0] snap_shift_i,    // q* of a DDM snapshot
  output logic                                         snap_release_o,
  output logic                                         snap_rd_en_o,
  output logic       [SNAP_ADDR_W-1:0]                 snap_rd_addr_o,
  input  beat_t                                        snap_rd_data_i,
  // CALIBRATION AND CHANNEL MAP TABLES
  output logic                                         cal_rd_en_o,
  output logic                                         cal_bank_o,
  output logic       [      VCH_W-1:0]                 cal_addr_o,
  input  cplx_t                                        cal_data_i,
  output logic                                         map_rd_en_o,
  output logic                                         map_bank_o,
  output logic       [      VCH_W-1:0]                 map_addr_o,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic       [           15:0]                 map_data_i,      // reserved bits ignored
  /* verilator lint_on UNUSEDSIGNAL */
  // GRIDS TO THE AZIMUTH TRANSFORM
  output logic       [            1:0]                 grid_full_o,
  output logic       [            1:0]                 grid_slot_o,
  output logic       [            1:0]                 grid_ovf_o,
  input  logic                                         grid_release_i,
  input  logic                                         grid_rd_en_i,
  input  logic                                         grid_rd_buf_i,
  input  logic       [GRID_ADDR_W-1:0]                 grid_rd_addr_i,
  output cplx_t      [            1:0]                 grid_rd_data_o   // even row, odd row
);

  localparam int unsigned GRID_ROWS = 16;
  localparam int unsigned GRID_COLS = 64;
  localparam int unsigned LANES_PER_BEAT = AXI_DATA_W / 32;
  localparam int unsigned SELECT_W = $clog2(LANES_PER_BEAT);
  localparam int unsigned CMUL_LATENCY = 3;
  localparam int unsigned WRITE_DELAY = CMUL_LATENCY + 2;  // RAM read, operand register, cmul
  localparam int unsigned SAMPLE_IDX_W = SNAP_ADDR_W - 1 + SELECT_W;

  typedef struct packed {
    logic valid;
    logic [3:0] row;
    logic [5:0] column;
  } cell_t;

  // WALK
  logic active_q;
  logic [VCH_W-1:0] vch_q;
  logic src_q;  // snapshot buffer being walked
  logic dst_q;  // grid buffer being written
  logic release_grid_q;  // grid the azimuth side releases next
  logic slot_q;
  logic [DDM_BAND_W-1:0] shift_q;
  logic start;
  logic walk_last;
  logic [1:0] grid_busy_q;
  logic [WRITE_DELAY:0] pending_q;  // a walked channel is still in the pipeline

  assign start = !active_q && (pending_q == '0) && snap_full_i[src_q] && !grid_busy_q[dst_q];
  assign walk_last = active_q && (32'(vch_q) == NUM_VCH - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      vch_q <= '0;
      src_q <= 1'b0;
      slot_q <= 1'b0;
      shift_q <= '0;
      pending_q <= '0;
    end else begin
      pending_q <= {pending_q[WRITE_DELAY-1:0], active_q};
      if (start) begin
        active_q <= 1'b1;
        vch_q <= '0;
        slot_q <= snap_slot_i[src_q];
        shift_q <= snap_shift_i[src_q];
      end else if (walk_last) begin
        active_q <= 1'b0;
        src_q <= !src_q;
      end else if (active_q) begin
        vch_q <= vch_q + VCH_W'(1);
      end
    end
  end

  // SAMPLE OF THE CHANNEL
  // In a DDM frame channel v of transmitter k takes row (q* + tx_band[k]) mod M
  // of the snapshot, and a disabled transmitter's channels write nothing.
  logic ddm;
  logic [TX_W-1:0] tx;
  logic [DDM_BAND_W-1:0] band;
  logic [SAMPLE_IDX_W-1:0] sample;
  logic enabled;

  assign ddm = (ctx_i[slot_q].prof.mimo == MIMO_DDM);
  assign tx = TX_W'(vch_q >> RX_W);
  assign band = (shift_q + ctx_i[slot_q].prof.tx_band[tx])
      & DDM_BAND_W'((32'd1 << ctx_i[slot_q].prof.ddm_bands) - 32'd1);
  assign sample = ddm ? SAMPLE_IDX_W'({band, vch_q[RX_W-1:0]}) : SAMPLE_IDX_W'(vch_q);
  assign enabled = !ddm || ctx_i[slot_q].prof.tx_enable[tx];

  // TABLE AND SNAPSHOT READS
  assign snap_rd_en_o = active_q;
  assign snap_rd_addr_o = {src_q, sample[SAMPLE_IDX_W-1:SELECT_W]};
  assign cal_rd_en_o = active_q;
  assign cal_bank_o = ctx_i[slot_q].prof.cal_bank;
  assign cal_addr_o = vch_q;
  assign map_rd_en_o = active_q;
  assign map_bank_o = ctx_i[slot_q].prof.map_bank;
  assign map_addr_o = vch_q;

  // The snapshot buffer stays full until its last read has been issued.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_release_o <= 1'b0;
    end else begin
      snap_release_o <= walk_last;
    end
  end

  // OPERANDS
  logic read_valid_q;
  logic read_enabled_q;
  logic [SELECT_W-1:0] read_select_q;
  cplx_t sample_q;
  cplx_t cal_q;
  cell_t cell_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_enabled_q <= 1'b0;
      cell_q <= '0;
    end else begin
      read_valid_q <= active_q;
      read_enabled_q <= active_q && enabled;
      cell_q <= '{
          valid: map_data_i[15] && read_valid_q && read_enabled_q,
          row: map_data_i[11:8],
          column: map_data_i[5:0]
      };
    end
  end

  always_ff @(posedge clk_i) begin
    read_select_q <= sample[SELECT_W-1:0];
    sample_q <= snap_rd_data_i[32*read_select_q+:32];
    cal_q <= cal_data_i;
  end

  // CALIBRATION
  cplx_t product;
  logic product_ovf;
  cell_t [CMUL_LATENCY-1:0] cell_pipe_q;

  sgr_cmul #(
    .SHIFT(14)
  ) u_cmul (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (1'b1),
    .a_i   (sample_q),
    .b_i   (cal_q),
    .p_o   (product),
    .ovf_o (product_ovf)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_pipe_q <= '0;
    end else begin
      cell_pipe_q <= {cell_pipe_q[CMUL_LATENCY-2:0], cell_q};
    end
  end

  // GRID WRITE
  cell_t write_cell;
  logic write_done;
  logic [1:0] ovf_q;
  logic [1:0] grid_slot_q;
  logic ovf_acc_q;

  assign write_cell = cell_pipe_q[CMUL_LATENCY-1];
  assign write_done = pending_q[WRITE_DELAY] && !pending_q[WRITE_DELAY-1] && !active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dst_q <= 1'b0;
      grid_busy_q <= '0;
      grid_slot_q <= '0;
      ovf_q <= '0;
      ovf_acc_q <= 1'b0;
      release_grid_q <= 1'b0;
    end else begin
      if (start) begin
        ovf_acc_q <= 1'b0;
      end else if (write_cell.valid && product_ovf) begin
        ovf_acc_q <= 1'b1;
      end
      if (write_done) begin
        grid_busy_q[dst_q] <= 1'b1;
        grid_slot_q[dst_q] <= slot_q;
        ovf_q[dst_q] <= ovf_acc_q;
        dst_q <= !dst_q;
      end
      if (grid_release_i) begin
        grid_busy_q[release_grid_q] <= 1'b0;
        release_grid_q <= !release_grid_q;
      end
    end
  end

  assign grid_full_o = grid_busy_q;
  assign grid_slot_o = grid_slot_q;
  assign grid_ovf_o  = ovf_q;

  // CELL VALID BITS
  // Unmapped cells read as zero, so a grid is cleared in the cycle its walk starts.
  logic [1:0][GRID_ROWS-1:0][GRID_COLS-1:0] cell_valid_q;
  logic [1:0] rd_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_valid_q <= '0;
    end else begin
      if (start) begin
        cell_valid_q[dst_q] <= '0;
      end
      if (write_cell.valid) begin
        cell_valid_q[dst_q][write_cell.row][write_cell.column] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grid_rd_en_i) begin
      rd_valid_q[0] <= cell_valid_q[grid_rd_buf_i][{
        grid_rd_addr_i[8:6], 1'b0
      }][grid_rd_addr_i[5:0]];
      rd_valid_q[1] <= cell_valid_q[grid_rd_buf_i][{
        grid_rd_addr_i[8:6], 1'b1
      }][grid_rd_addr_i[5:0]];
    end
  end

  // GRID RAMS, EVEN AND ODD ROWS
  cplx_t [1:0] ram_data;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    sgr_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(2 * GRID_ROWS * GRID_COLS / 2)
    ) u_grid (
      .clk_i    (clk_i),
      .rd_en_i  (grid_rd_en_i),
      .rd_addr_i({grid_rd_buf_i, grid_rd_addr_i}),
      .rd_data_o(ram_data[b]),
      .wr_en_i  (write_cell.valid && write_cell.row[0] == 1'(b)),
      .wr_addr_i({dst_q, write_cell.row[3:1], write_cell.column}),
      .wr_data_i(product)
    );

    assign grid_rd_data_o[b] = rd_valid_q[b] ? ram_data[b] : '0;
  end

  // CHECKS
  `SGR_ASSERT_INIT(channels_fill_beats, NUM_VCH % LANES_PER_BEAT == 0)
  `SGR_ASSERT_INIT(rows_fit_half, 32'(1 << SAMPLE_IDX_W) >= DDM_BANDS_MAX * NUM_RX)
  `SGR_ASSERT_KNOWN(start_known, start)
  `SGR_ASSERT(walk_of_full_snapshot, active_q |-> snap_full_i[src_q])
  `SGR_ASSERT(write_of_free_grid, write_cell.valid |-> !grid_busy_q[dst_q])
  `SGR_ASSERT(read_of_full_grid, grid_rd_en_i |-> grid_busy_q[grid_rd_buf_i])
  `SGR_ASSERT(read_not_written, grid_rd_en_i |-> !(write_cell.valid && grid_rd_buf_i == dst_q))
  `SGR_ASSERT(release_of_full, grid_release_i |-> grid_busy_q[release_grid_q])

endmodule
