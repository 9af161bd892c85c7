// build: list64
// plusargs: +out=$BUILD +scenario=error_table +scene=$ROOT/dv/tests/cases/three_targets.scene +max_cycles=16000000
--top-module tb_top
dv/common/sgr_tb_pkg.sv
dv/common/sgr_axi_mem_model.sv
dv/common/sgr_apb_host.sv
dv/common/sgr_xcvr_model.sv
dv/top/tb_top.sv
