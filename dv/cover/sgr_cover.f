dv/cover/sgr_cover_reset.sv
dv/cover/sgr_cover_ecc.sv
dv/cover/sgr_cover_range.sv
dv/cover/sgr_cover_doppler.sv
dv/cover/sgr_cover_cfar.sv
dv/cover/sgr_cover_status_bit.sv
dv/cover/sgr_cover_errors.sv
dv/cover/sgr_cover_frames.sv
dv/cover/sgr_cover_overlap.sv
dv/cover/sgr_cover_abort.sv
dv/cover/sgr_cover_ring.sv
dv/cover/sgr_cover_list.sv
dv/cover/sgr_cover_bfp_enc.sv
dv/cover/sgr_cover_bfp_dec.sv
dv/cover/sgr_cover_staging.sv
dv/cover/sgr_cover_compress.sv
dv/cover/sgr_cover_ddm.sv
dv/cover/sgr_cover_bind.sv
