# An eight-point lane has the smallest transform and so the least time
# between two of them. At MAX_LOG2=4 PDR had not converged after seven minutes.
[tasks]
prove
cover

[options]
prove: mode prove
prove: timeout 600
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D SGR_RANGE_MAX=256 sgr_pkg.sv sgr_ram_1r1w.sv sgr_ram_1p.sv sgr_fifo.sv sgr_cmul.sv sgr_fft_twiddle_rom.sv sgr_fft_line.sv sgr_fft_stage.sv sgr_fft_lane.sv fv_fft_lane_scale.sv -G MAX_LOG2=3 --top fv_fft_lane_scale
prep -top fv_fft_lane_scale

[files]
rtl/sgr_config.svh
rtl/sgr_assert.svh
rtl/sgr_pkg.sv
rtl/sgr_ram_1r1w.sv
rtl/sgr_ram_1p.sv
rtl/sgr_fifo.sv
rtl/sgr_cmul.sv
rtl/sgr_fft_twiddle_rom.sv
rtl/sgr_fft_line.sv
rtl/sgr_fft_stage.sv
rtl/sgr_fft_lane.sv
dv/formal/fv_fft_lane_scale.sv
