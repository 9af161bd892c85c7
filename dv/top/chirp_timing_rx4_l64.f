// build: rx4
// plusargs: +out=$BUILD +scenario=continuous +frames=3 +n_log2=9 +l_log2=6 +range_scale=3f +doppler_scale=0f +power_shift=6
// plusargs: +beat_interval=9 +chirp_period=7200 +max_cycles=28000000 +scene=$ROOT/dv/tests/cases/five_targets_512.scene
// post: python3 $ROOT/dv/top/check_e2e.py $BUILD
--top-module tb_top
dv/common/sgr_tb_pkg.sv
dv/common/sgr_axi_mem_model.sv
dv/common/sgr_apb_host.sv
dv/common/sgr_xcvr_model.sv
dv/top/tb_top.sv
