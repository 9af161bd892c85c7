// build: rx4
// plusargs: +out=$BUILD +scenario=e2e +ddm +ddm_bands=2 +l_log2=5 +doppler_scale=03 +cfar_gd=1 +cfar_td=2 +ambig_shift=4 +tx_enable=482 +tx_bands=130101010121 +scene=$ROOT/dv/tests/cases/ddm_three_targets.scene
// post: python3 $ROOT/dv/top/check_e2e.py $BUILD --detect 20:3 --detect 45:-6 --detect 91:0
--top-module tb_top
dv/common/sgr_tb_pkg.sv
dv/common/sgr_axi_mem_model.sv
dv/common/sgr_apb_host.sv
dv/common/sgr_xcvr_model.sv
dv/top/tb_top.sv
