// plusargs: +out=$BUILD +scenario=continuous +compress +frames=3 +n_log2=9 +l_log2=8 +range_scale=ff +doppler_scale=0f +power_shift=4
// plusargs: +ddm +ddm_bands=4 +ambig_shift=4 +tx_enable=fff +tx_bands=ba9876543210
// plusargs: +beat_interval=9 +chirp_period=7200 +max_cycles=12000000 +scene=$ROOT/dv/tests/cases/ddm_two_targets_60db.scene
// post: python3 $ROOT/dv/top/check_e2e.py $BUILD --accuracy --detect 103:42 --detect 42:218
--top-module tb_top
dv/common/sgr_tb_pkg.sv
dv/common/sgr_axi_mem_model.sv
dv/common/sgr_apb_host.sv
dv/common/sgr_xcvr_model.sv
dv/top/tb_top.sv
