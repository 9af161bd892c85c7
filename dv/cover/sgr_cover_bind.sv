// Cover modules bound into the units for make coverage.

// FUNCTIONAL POINTS
bind sgr_range_fft sgr_cover_range cover_range (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .ctx_i     (ctx_i),
  .in_valid_i(in_valid_i),
  .in_ready_i(in_ready_o),
  .in_i      (in_i)
);

bind sgr_doppler sgr_cover_doppler cover_doppler (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .ctx_i        (ctx_i),
  .frame_valid_i(frame_valid_i),
  .frame_ready_i(frame_ready_o),
  .frame_slot_i (frame_slot_i)
);

bind sgr_cfar sgr_cover_cfar #(
  .MODE(CFAR_CA)
) cover_cfar_ca (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .row_prepare_i(prep),
  .first_row_i  (prep_row == '0),
  .last_row_i   (ROWS_W'(prep_row) + 1'b1 == range_size),
  .prof_i       (prof)
);

bind sgr_cfar sgr_cover_cfar #(
  .MODE(CFAR_GO)
) cover_cfar_go (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .row_prepare_i(prep),
  .first_row_i  (prep_row == '0),
  .last_row_i   (ROWS_W'(prep_row) + 1'b1 == range_size),
  .prof_i       (prof)
);

bind sgr_cfar sgr_cover_cfar #(
  .MODE(CFAR_SO)
) cover_cfar_so (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .row_prepare_i(prep),
  .first_row_i  (prep_row == '0),
  .last_row_i   (ROWS_W'(prep_row) + 1'b1 == range_size),
  .prof_i       (prof)
);

bind sgr_ctrl_irq sgr_cover_errors cover_errors (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .err_status_i(err_status_o)
);

bind sgr_ctrl_seq sgr_cover_frames cover_frames (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .frame_grant_i  (frame_grant_o),
  .frame_slot_i   (frame_slot_o),
  .frame_prof_i   (frame_prof_o),
  .slot_state_i   (slot_state_o),
  .ctx_i          (ctx_o),
  .doppler_taken_i(dop_given_q),
  .angle_done_i   (snap_seen_q)
);

bind sgr_top sgr_cover_overlap cover_overlap (
  .clk_i        (clk_i),
  .rst_ni       (rst_n),
  .ctx_i        (ctx),
  .slot_state_i (u_ctrl.u_seq.state_q),
  .aborted_i    (u_ctrl.u_seq.aborted_q),
  .gather_busy_i(!u_angle.gather_ready),
  .gather_slot_i(u_angle.u_gather.slot_q),
  .snap_busy_i  (u_angle.u_gather.busy_q),
  .snap_slot_i  (u_angle.snap_slot),
  .grid_full_i  (u_angle.grid_full),
  .grid_slot_i  (u_angle.grid_slot),
  .tr_full_i    (u_angle.tr_full),
  .tr_slot_i    (u_angle.tr_slot),
  .pw_valid_i   (u_angle.pw_valid),
  .pw_slot_i    (u_angle.pw_slot)
);

bind sgr_ingress_frame sgr_cover_abort cover_abort (
  .clk_i               (clk_i),
  .rst_ni              (rst_ni),
  .live_i              (rec_live),
  .port_start_abort_i  (port_start_abort_i),
  .port_slot_i         (port_slot_i),
  .port_overflow_i     (port_overflow_i),
  .port_overflow_slot_i(port_overflow_slot_i)
);

bind sgr_pcloud sgr_cover_ring cover_ring (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .ring_wr_ptr_i(ring_wr_ptr_o),
  .ring_full_i  (ring_full_o)
);

bind sgr_det_list sgr_cover_list cover_list (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .drop_i          (in_fire && in_entry && !in_keep),
  .end_with_drops_i(out_valid_o && out_ready_i && out_o.kind == TOKEN_END && out_o.dropped != '0)
);

bind sgr_top sgr_cover_compress cover_compress (
  .clk_i          (clk_i),
  .rst_ni         (rst_n),
  .ctx_i          (ctx),
  .slot_state_i   (u_ctrl.u_seq.state_q),
  .doppler_taken_i(u_ctrl.u_seq.dop_given_q),
  .doppler_done_i (u_ctrl.u_seq.dop_done_o),
  .snap_busy_i    (u_angle.u_gather.busy_q),
  .snap_slot_i    (u_angle.snap_slot),
  .write_accept_i (wr_req_valid[WR_CUBE] && wr_req_ready[WR_CUBE]),
  .abort_i        (frame_abort),
  .abort_slot_i   (frame_abort_slot)
);

// BLOCK CODEC
bind sgr_cube_stage sgr_cover_bfp_enc #(
  .UNIT("cube_writer")
) cover_stage_encoder (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .valid_i   (valid_o),
  .exponent_i(block_o.exponent),
  .clip_i    (clip_o)
);

bind sgr_doppler_writer sgr_cover_bfp_enc #(
  .UNIT("doppler")
) cover_writer_encoder (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .valid_i   (enc_valid),
  .exponent_i(enc_block.exponent),
  .clip_i    (enc_clip)
);

bind sgr_doppler_fill sgr_cover_bfp_dec #(
  .UNIT("doppler")
) cover_fill_decoder (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .format_err_i(format_err_o)
);

bind sgr_angle_gather sgr_cover_bfp_dec #(
  .UNIT("angle")
) cover_gather_decoder (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .format_err_i(format_err_o)
);

// ECC MEMORIES
bind sgr_ingress sgr_cover_ecc #(
  .MEMORY(ECC_CHIRP)
) cover_chirp_ecc (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .ecc_event_i(ecc_event_o)
);

bind sgr_cube_writer sgr_cover_ecc #(
  .MEMORY(ECC_TILE)
) cover_tile_ecc (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .ecc_event_i(ecc_event_o)
);

bind sgr_doppler sgr_cover_ecc #(
  .MEMORY(ECC_PLANE)
) cover_plane_ecc (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .ecc_event_i(ecc_event_o)
);

bind sgr_cube_stage sgr_cover_staging cover_staging_ecc (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .corrected_i    (corrected_o),
  .uncorrectable_i(uncorrectable_o)
);

// RESET DURING TRAFFIC
bind sgr_ingress sgr_cover_reset #(
  .UNIT("ingress")
) cover_ingress_reset (
  .clk_i (clk_i),
  .rst_ni(rst_ni),
  .busy_i(s_axis_tvalid_i != '0 || beat_valid_o)
);

bind sgr_repair sgr_cover_reset #(
  .UNIT("repair")
) cover_repair_reset (
  .clk_i (clk_i),
  .rst_ni(rst_ni),
  .busy_i(in_valid_i || out_valid_o)
);

bind sgr_range_fft sgr_cover_reset #(
  .UNIT("range_fft")
) cover_range_fft_reset (
  .clk_i (clk_i),
  .rst_ni(rst_ni),
  .busy_i(in_valid_i || out_valid_o)
);

bind sgr_cube_writer sgr_cover_reset #(
  .UNIT("cube_writer")
) cover_cube_writer_reset (
  .clk_i (clk_i),
  .rst_ni(rst_ni),
  .busy_i(in_valid_i || wr_req_valid_o)
);

bind sgr_mem_port sgr_cover_reset #(
  .UNIT("mem_port")
) cover_mem_port_reset (
  .clk_i (clk_i),
  .rst_ni(rst_ni),
  .busy_i(!idle_o || wr_req_valid_i != '0 || rd_req_valid_i != '0)
);

bind sgr_doppler sgr_cover_reset #(
  .UNIT("doppler")
) cover_doppler_reset (
  .clk_i (clk_i),
  .rst_ni(rst_ni),
  .busy_i(rd_req_valid_o || rd_resp_valid_i || wr_req_valid_o || pow_valid_o)
);

bind sgr_cfar sgr_cover_reset #(
  .UNIT("cfar")
) cover_cfar_reset (
  .clk_i (clk_i),
  .rst_ni(rst_ni),
  .busy_i(pow_valid_i || det_valid_o)
);

bind sgr_det_list sgr_cover_reset #(
  .UNIT("det_list")
) cover_det_list_reset (
  .clk_i (clk_i),
  .rst_ni(rst_ni),
  .busy_i(in_valid_i || out_valid_o)
);

bind sgr_angle sgr_cover_reset #(
  .UNIT("angle")
) cover_angle_reset (
  .clk_i (clk_i),
  .rst_ni(rst_ni),
  .busy_i(det_valid_i || rec_valid_o || u_record.tok_out_valid || u_record.state_q != '0)
);

bind sgr_pcloud sgr_cover_reset #(
  .UNIT("pcloud")
) cover_pcloud_reset (
  .clk_i (clk_i),
  .rst_ni(rst_ni),
  .busy_i(rec_valid_i || wr_req_valid_o || requests_out_q != '0)
);

bind sgr_ctrl sgr_cover_reset #(
  .UNIT("ctrl")
) cover_ctrl_reset (
  .clk_i (clk_i),
  .rst_ni(rst_ni),
  .busy_i(psel_i || frame_start_i)
);

// DOPPLER-DIVISION MIMO
bind sgr_ctrl_seq sgr_cover_ddm #(
  .UNIT("ctrl")
) cover_ddm (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .ctx_i        (ctx_q),
  .frame_i      (frame_grant_o),
  .frame_prof_i (frame_prof_o),
  .busy_i       ({state_q[1] != SLOT_FREE, state_q[0] != SLOT_FREE}),
  .newer_i      (newest_q),
  .shift_i      ('0),
  .tie_i        (1'b0),
  .ambiguous_i  (1'b0),
  .skip_i       (1'b0),
  .skip_mapped_i(1'b0),
  .cell_i       (1'b0),
  .wrap_left_i  (1'b0),
  .wrap_right_i (1'b0),
  .wrap_peak_i  (1'b0)
);

// A buffer holds work of slot s from its fill to the end of its write-back.
bind sgr_doppler sgr_cover_ddm #(
  .UNIT("doppler")
) cover_ddm (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .ctx_i        (ctx_i),
  .frame_i      (frame_fire),
  .frame_prof_i (ctx_i[frame_slot_i].prof),
  .busy_i       ({
    (buf_state_q[0] != BUF_FREE && desc_q[0].slot)
        || (buf_state_q[1] != BUF_FREE && desc_q[1].slot)
        || (buf_state_q[2] != BUF_FREE && desc_q[2].slot),
    (buf_state_q[0] != BUF_FREE && !desc_q[0].slot)
        || (buf_state_q[1] != BUF_FREE && !desc_q[1].slot)
        || (buf_state_q[2] != BUF_FREE && !desc_q[2].slot)
  }),
  .newer_i      (frame_slot_q),
  .shift_i      ('0),
  .tie_i        (1'b0),
  .ambiguous_i  (1'b0),
  .skip_i       (1'b0),
  .skip_mapped_i(1'b0),
  .cell_i       (1'b0),
  .wrap_left_i  (1'b0),
  .wrap_right_i (1'b0),
  .wrap_peak_i  (1'b0)
);

// A cell's window wraps when its training or peak neighbours lie past either end of the row,
// which is F cells long in a DDM frame.
bind sgr_cfar sgr_cover_ddm #(
  .UNIT("cfar")
) cover_ddm (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .ctx_i        (ctx_i),
  .frame_i      (prep && prep_row == '0),
  .frame_prof_i (prof),
  .busy_i       ({
    (head_valid && head.slot) || (in_fire && pow_i.slot),
    (head_valid && !head.slot) || (in_fire && !pow_i.slot)
  }),
  .newer_i      (pow_i.slot),
  .shift_i      ('0),
  .tie_i        (1'b0),
  .ambiguous_i  (1'b0),
  .skip_i       (1'b0),
  .skip_mapped_i(1'b0),
  .cell_i       (u_local.emit && ctx_i[u_local.ret_q.ctx_slot].prof.mimo == MIMO_DDM),
  .wrap_left_i  (ctx_i[u_local.ret_q.ctx_slot].prof.cfar_doppler_en
      && 10'(u_local.tag_q3.centre) < 10'(u_local.ret_q.guard) + 10'(u_local.ret_q.train)),
  .wrap_right_i (ctx_i[u_local.ret_q.ctx_slot].prof.cfar_doppler_en
      && 10'(u_local.tag_q3.centre) + 10'(u_local.ret_q.guard) + 10'(u_local.ret_q.train)
      > 10'(u_local.ret_q.loop_mask)),
  .wrap_peak_i  (ctx_i[u_local.ret_q.ctx_slot].prof.cfar_peak_en
      && (u_local.tag_q3.centre == '0 || u_local.tag_q3.centre == u_local.ret_q.loop_mask))
);

// A detection is at work from its snapshot buffer to its grid buffer.
bind sgr_angle sgr_cover_ddm #(
  .UNIT("angle")
) cover_ddm (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .ctx_i        (ctx_i),
  .frame_i      (u_gather.u_bands.push),
  .frame_prof_i (u_gather.u_bands.prof),
  .busy_i       ({
    (u_gather.busy_q[0] && snap_slot[0]) || (u_gather.busy_q[1] && snap_slot[1])
        || (grid_full[0] && grid_slot[0]) || (grid_full[1] && grid_slot[1]),
    (u_gather.busy_q[0] && !snap_slot[0]) || (u_gather.busy_q[1] && !snap_slot[1])
        || (grid_full[0] && !grid_slot[0]) || (grid_full[1] && !grid_slot[1])
  }),
  .newer_i      (u_gather.slot_q),
  .shift_i      (u_gather.u_bands.best_q),
  .tie_i        (u_gather.u_bands.first_q == u_gather.u_bands.second_q),
  .ambiguous_i  (rec_valid_o && rec_ready_i && rec_o.kind == TOKEN_ENTRY && rec_o.rec.flags[2]),
  .skip_i       (u_scatter.active_q && !u_scatter.enabled),
  .skip_mapped_i(u_scatter.read_valid_q && !u_scatter.read_enabled_q && map_data_i[15]),
  .cell_i       (1'b0),
  .wrap_left_i  (1'b0),
  .wrap_right_i (1'b0),
  .wrap_peak_i  (1'b0)
);
