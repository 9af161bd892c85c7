+incdir+rtl
rtl/sgr_pkg.sv
rtl/sgr_rst_sync.sv
rtl/sgr_ram_1p.sv
rtl/sgr_ram_1r1w.sv
rtl/sgr_fifo.sv
rtl/sgr_skid.sv
rtl/sgr_secded_pkg.sv
rtl/sgr_secded_enc.sv
rtl/sgr_secded_dec.sv
rtl/sgr_bfp_enc.sv
rtl/sgr_bfp_dec.sv
rtl/sgr_cmul.sv
rtl/sgr_fft_twiddle_rom.sv
rtl/sgr_fft_line.sv
rtl/sgr_fft_stage.sv
rtl/sgr_fft_lane.sv
rtl/sgr_ecc_inject.sv
rtl/sgr_ingress_port.sv
rtl/sgr_ingress_buffer.sv
rtl/sgr_ingress_frame.sv
rtl/sgr_ingress_write.sv
rtl/sgr_ingress_read.sv
rtl/sgr_ingress.sv
rtl/sgr_repair_taper_rom.sv
rtl/sgr_repair_detect.sv
rtl/sgr_repair_taper.sv
rtl/sgr_repair.sv
rtl/sgr_range_fft.sv
rtl/sgr_cube_stage.sv
rtl/sgr_tile_buffer.sv
rtl/sgr_cube_writer_frames.sv
rtl/sgr_cube_writer.sv
rtl/sgr_mem_slice.sv
rtl/sgr_mem_port.sv
rtl/sgr_doppler_results.sv
rtl/sgr_doppler_output.sv
rtl/sgr_doppler_compute.sv
rtl/sgr_doppler_fill.sv
rtl/sgr_doppler_planes.sv
rtl/sgr_doppler_power.sv
rtl/sgr_doppler_writer.sv
rtl/sgr_doppler_watermark.sv
rtl/sgr_doppler.sv
rtl/sgr_cfar_rows.sv
rtl/sgr_cfar_select.sv
rtl/sgr_cfar_lanes.sv
rtl/sgr_cfar_local.sv
rtl/sgr_cfar_threshold.sv
rtl/sgr_cfar.sv
rtl/sgr_det_list.sv
rtl/sgr_angle_azimuth.sv
rtl/sgr_angle_bands.sv
rtl/sgr_angle_elevation.sv
rtl/sgr_angle_gather.sv
rtl/sgr_angle_peak.sv
rtl/sgr_angle_record.sv
rtl/sgr_angle_scatter.sv
rtl/sgr_angle.sv
rtl/sgr_pcloud.sv
rtl/sgr_ctrl_apb.sv
rtl/sgr_ctrl_check.sv
rtl/sgr_ctrl_counts.sv
rtl/sgr_ctrl_ecc.sv
rtl/sgr_ctrl_irq.sv
rtl/sgr_ctrl_seq.sv
rtl/sgr_ctrl_table.sv
rtl/sgr_ctrl_tables.sv
rtl/sgr_ctrl.sv
rtl/sgr_top.sv
