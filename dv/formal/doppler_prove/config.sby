[options]
mode prove
depth 1
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D SGR_NUM_RX=4 -D SGR_RANGE_MAX=256 sgr_pkg.sv fv_bfp_dec_cut.sv sgr_doppler_fill.sv fv_doppler_compute_cut.sv fv_doppler_power_cut.sv fv_doppler_planes_cut.sv fv_doppler_writer_cut.sv sgr_doppler_watermark.sv sgr_doppler.sv fv_doppler.sv --top fv_doppler
prep -top fv_doppler

[files]
rtl/sgr_config.svh
rtl/sgr_assert.svh
rtl/sgr_pkg.sv
rtl/sgr_doppler_fill.sv
dv/formal/fv_bfp_dec_cut.sv
rtl/sgr_doppler_watermark.sv
rtl/sgr_doppler.sv
dv/formal/fv_doppler_compute_cut.sv
dv/formal/fv_doppler_power_cut.sv
dv/formal/fv_doppler_planes_cut.sv
dv/formal/fv_doppler_writer_cut.sv
dv/formal/fv_doppler.sv
