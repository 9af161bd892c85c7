// plusargs: +out=$BUILD +scenario=continuous +compress +frames=3 +n_log2=9 +l_log2=8 +range_scale=3f +doppler_scale=0f +power_shift=6
// plusargs: +ddm +ddm_bands=4 +cfar_gd=1 +cfar_td=2 +ambig_shift=4 +tx_enable=fff +tx_bands=ba9876543210
// plusargs: +beat_interval=9 +chirp_period=7200 +max_cycles=8000000 +scene=$ROOT/dv/tests/cases/ddm_three_targets.scene
// post: python3 $ROOT/dv/top/check_e2e.py $BUILD --detect 20:3 --detect 45:-6 --detect 91:0
--top-module tb_top
dv/common/sgr_tb_pkg.sv
dv/common/sgr_axi_mem_model.sv
dv/common/sgr_apb_host.sv
dv/common/sgr_xcvr_model.sv
dv/top/tb_top.sv
