[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
prove: timeout 1200
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS -D SGR_LIST_DEPTH=16 -D SGR_RANGE_MAX=256 sgr_pkg.sv sgr_ram_1p.sv sgr_det_list.sv fv_det_list.sv --top fv_det_list
cover: read_slang -D SYNTHESIS -D SGR_LIST_DEPTH=4 -D SGR_RANGE_MAX=256 sgr_pkg.sv sgr_ram_1p.sv sgr_det_list.sv fv_det_list.sv --top fv_det_list
prep -top fv_det_list

[files]
rtl/sgr_config.svh
rtl/sgr_assert.svh
rtl/sgr_pkg.sv
rtl/sgr_ram_1p.sv
rtl/sgr_det_list.sv
dv/formal/fv_det_list.sv
