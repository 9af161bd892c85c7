// Doppler-division paths of the unit it is bound into.
module sgr_cover_ddm
  import sgr_pkg::*;
#(
  parameter string UNIT = ""  // ctrl, doppler, cfar or angle
) (
  input logic                         clk_i,
  input logic                         rst_ni,
  input frame_ctx_t  [           1:0] ctx_i,
  // FRAME EVENT
  input logic                         frame_i,          // grant, intake, first row or decision
  input profile_t                     frame_prof_i,
  // SLOTS AT WORK IN THE UNIT
  input logic        [           1:0] busy_i,
  input logic                         newer_i,          // slot of the later frame
  // BAND DECISION AND RECORDS
  input logic        [DDM_BAND_W-1:0] shift_i,          // q* at the decision
  input logic                         tie_i,            // S2 equal to S1
  input logic                         ambiguous_i,      // record out with the ambiguity flag
  // GRID WALK
  input logic                         skip_i,           // channel of a disabled transmitter
  input logic                         skip_mapped_i,    // the same with a valid map entry
  // CFAR CELL DECIDED
  input logic                         cell_i,
  input logic                         wrap_left_i,
  input logic                         wrap_right_i,
  input logic                         wrap_peak_i
);

  logic ddm;
  logic m4;
  logic m8;
  logic m16;
  logic ddm_after_tdm;
  logic tdm_after_ddm;
  logic [NLOG2_W-1:0] fold_log2;
  logic widest;

  assign ddm = frame_i && frame_prof_i.mimo == MIMO_DDM;
  assign m4  = ddm && frame_prof_i.ddm_bands == 3'd2;
  assign m8  = ddm && frame_prof_i.ddm_bands == 3'd3;
  assign m16 = ddm && frame_prof_i.ddm_bands == 3'd4;

  // Both slots hold work here and the later frame's mode differs from the earlier one's.
  assign ddm_after_tdm = busy_i == 2'b11 && ctx_i[newer_i].prof.mimo == MIMO_DDM
      && ctx_i[!newer_i].prof.mimo == MIMO_TDM;
  assign tdm_after_ddm = busy_i == 2'b11 && ctx_i[newer_i].prof.mimo == MIMO_TDM
      && ctx_i[!newer_i].prof.mimo == MIMO_DDM;

  // Left and right training windows adjacent across the wrap, 2 * (gd + td) + 1 = F - 1
  assign fold_log2 = frame_prof_i.l_log2 - NLOG2_W'(frame_prof_i.ddm_bands);
  assign widest = ddm && frame_prof_i.cfar_doppler_en
      && 9'd2 * (9'(frame_prof_i.cfar_gd) + 9'(frame_prof_i.cfar_td)) + 9'd2 == 9'd1 << fold_log2;

  // CONTROL
  if (UNIT == "ctrl") begin : ctrl
    granted_m4 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m4);
    granted_m8 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m8);
    granted_m16 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m16);
    granted_disabled_tx :
    cover property (@(posedge clk_i) disable iff (!rst_ni) ddm && frame_prof_i.tx_enable != '1);

    slots_ddm_after_tdm :
    cover property (@(posedge clk_i) disable iff (!rst_ni) ddm_after_tdm);
    slots_tdm_after_ddm :
    cover property (@(posedge clk_i) disable iff (!rst_ni) tdm_after_ddm);
  end

  // DOPPLER ENGINE
  if (UNIT == "doppler") begin : doppler
    taken_m4 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m4);
    taken_m8 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m8);
    taken_m16 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m16);

    buffers_ddm_after_tdm :
    cover property (@(posedge clk_i) disable iff (!rst_ni) ddm_after_tdm);
    buffers_tdm_after_ddm :
    cover property (@(posedge clk_i) disable iff (!rst_ni) tdm_after_ddm);
  end

  // CFAR
  if (UNIT == "cfar") begin : cfar
    rows_m4 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m4);
    rows_m8 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m8);
    rows_m16 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m16);
    rows_widest_window :
    cover property (@(posedge clk_i) disable iff (!rst_ni) widest);

    fold_wrap_left :
    cover property (@(posedge clk_i) disable iff (!rst_ni) cell_i && wrap_left_i);
    fold_wrap_right :
    cover property (@(posedge clk_i) disable iff (!rst_ni) cell_i && wrap_right_i);
    fold_wrap_peak :
    cover property (@(posedge clk_i) disable iff (!rst_ni) cell_i && wrap_peak_i);

    rows_ddm_after_tdm :
    cover property (@(posedge clk_i) disable iff (!rst_ni) ddm_after_tdm);
    rows_tdm_after_ddm :
    cover property (@(posedge clk_i) disable iff (!rst_ni) tdm_after_ddm);
  end

  // ANGLE ENGINE
  if (UNIT == "angle") begin : angle
    decided_m4 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m4);
    decided_m8 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m8);
    decided_m16 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m16);

    shift_0 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m16 && shift_i == 4'd0);
    shift_1 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m16 && shift_i == 4'd1);
    shift_2 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m16 && shift_i == 4'd2);
    shift_3 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m16 && shift_i == 4'd3);
    shift_4 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m16 && shift_i == 4'd4);
    shift_5 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m16 && shift_i == 4'd5);
    shift_6 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m16 && shift_i == 4'd6);
    shift_7 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m16 && shift_i == 4'd7);
    shift_8 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m16 && shift_i == 4'd8);
    shift_9 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m16 && shift_i == 4'd9);
    shift_10 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m16 && shift_i == 4'd10);
    shift_11 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m16 && shift_i == 4'd11);
    shift_12 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m16 && shift_i == 4'd12);
    shift_13 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m16 && shift_i == 4'd13);
    shift_14 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m16 && shift_i == 4'd14);
    shift_15 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) m16 && shift_i == 4'd15);

    tie :
    cover property (@(posedge clk_i) disable iff (!rst_ni) ddm && tie_i);
    ambiguous_record :
    cover property (@(posedge clk_i) disable iff (!rst_ni) ambiguous_i);

    disabled_tx_skipped :
    cover property (@(posedge clk_i) disable iff (!rst_ni) skip_i);
    disabled_tx_mapped :
    cover property (@(posedge clk_i) disable iff (!rst_ni) skip_mapped_i);

    snapshots_ddm_after_tdm :
    cover property (@(posedge clk_i) disable iff (!rst_ni) ddm_after_tdm);
    snapshots_tdm_after_ddm :
    cover property (@(posedge clk_i) disable iff (!rst_ni) tdm_after_ddm);
  end

endmodule
