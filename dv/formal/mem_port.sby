[tasks]
tags: tag_harness bmc3_engine
tags_deep: tag_harness bmc3_engine
writes: smt_engine
order: smt_engine
cover: smt_engine
tag_limit: tag_harness

[options]
tags: mode bmc
tags: depth 22
tags: timeout 900
tags_deep: mode bmc
tags_deep: depth 40
tags_deep: timeout 21600
writes: mode bmc
writes: depth 39
writes: timeout 600
order: mode bmc
order: depth 16
order: timeout 600
cover: mode cover
cover: depth 20
tag_limit: mode cover
tag_limit: depth 40

[engines]
smt_engine: smtbmc bitwuzla
bmc3_engine: abc bmc3
tag_limit: smtbmc yices

[script]
tag_harness: read_slang -D SYNTHESIS -D SGR_RANGE_MAX=256 -D FV_TAG_TASK sgr_pkg.sv sgr_mem_slice.sv sgr_mem_port.sv fv_mem_port.sv --top fv_mem_port
writes: read_slang -D SYNTHESIS -D SGR_RANGE_MAX=256 -D FV_WRITE_TASK sgr_pkg.sv sgr_mem_slice.sv sgr_mem_port.sv fv_mem_port.sv --top fv_mem_port
order: read_slang -D SYNTHESIS -D SGR_RANGE_MAX=256 -D FV_WRITE_TASK -D FV_ORDER_TASK sgr_pkg.sv sgr_mem_slice.sv sgr_mem_port.sv fv_mem_port.sv --top fv_mem_port
cover: read_slang -D SYNTHESIS -D SGR_RANGE_MAX=256 sgr_pkg.sv sgr_mem_slice.sv sgr_mem_port.sv fv_mem_port.sv --top fv_mem_port
prep -top fv_mem_port
# The write tasks take the read error flag as a free input. It only holds a
# failing B response back while a read error takes the error log.
writes: flatten
writes: cutpoint w:u_dut.r_error
writes: opt_clean
order: flatten
order: cutpoint w:u_dut.r_error
order: opt_clean

[files]
rtl/sgr_config.svh
rtl/sgr_assert.svh
rtl/sgr_pkg.sv
rtl/sgr_mem_slice.sv
rtl/sgr_mem_port.sv
dv/formal/fv_mem_port.sv
