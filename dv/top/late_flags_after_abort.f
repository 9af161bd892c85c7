// plusargs: +out=$BUILD +scenario=late_flags_after_abort +scene=$ROOT/dv/tests/cases/ddm_three_targets.scene
// post: python3 $ROOT/dv/top/check_e2e.py $BUILD
--top-module tb_top
dv/common/sgr_tb_pkg.sv
dv/common/sgr_axi_mem_model.sv
dv/common/sgr_apb_host.sv
dv/common/sgr_xcvr_model.sv
dv/top/tb_top.sv
