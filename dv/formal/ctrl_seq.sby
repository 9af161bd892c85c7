[tasks]
prove
cover

[options]
prove: mode prove
prove: timeout 300
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D SGR_RANGE_MAX=256 sgr_pkg.sv sgr_ctrl_seq.sv fv_ctrl_seq.sv --top fv_ctrl_seq
prep -top fv_ctrl_seq

[files]
rtl/sgr_config.svh
rtl/sgr_assert.svh
rtl/sgr_pkg.sv
rtl/sgr_ctrl_seq.sv
dv/formal/fv_ctrl_seq.sv
