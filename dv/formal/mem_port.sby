[tasks]
bmc
order
cover

[options]
bmc: mode bmc
bmc: depth 20
bmc: timeout 900
order: mode bmc
order: depth 14
order: timeout 600
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
bmc: read_slang -D SYNTHESIS -D SGR_RANGE_MAX=256 sgr_pkg.sv sgr_mem_port.sv fv_mem_port.sv --top fv_mem_port
order: read_slang -D SYNTHESIS -D SGR_RANGE_MAX=256 -D FV_ORDER_TASK sgr_pkg.sv sgr_mem_port.sv fv_mem_port.sv --top fv_mem_port
cover: read_slang -D SYNTHESIS -D SGR_RANGE_MAX=256 sgr_pkg.sv sgr_mem_port.sv fv_mem_port.sv --top fv_mem_port
prep -top fv_mem_port

[files]
rtl/sgr_config.svh
rtl/sgr_assert.svh
rtl/sgr_pkg.sv
rtl/sgr_mem_port.sv
dv/formal/fv_mem_port.sv
