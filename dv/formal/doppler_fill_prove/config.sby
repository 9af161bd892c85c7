[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D SGR_NUM_RX=4 -D SGR_RANGE_MAX=256 sgr_pkg.sv fv_bfp_dec_cut.sv sgr_doppler_fill.sv fv_doppler_fill.sv --top fv_doppler_fill
prep -top fv_doppler_fill

[files]
rtl/sgr_config.svh
rtl/sgr_assert.svh
rtl/sgr_pkg.sv
rtl/sgr_doppler_fill.sv
dv/formal/fv_bfp_dec_cut.sv
dv/formal/fv_doppler_fill.sv
