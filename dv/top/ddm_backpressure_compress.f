// plusargs: +out=$BUILD +scenario=ddm_profiles +compress +mem_stall=35 +read_latency=200 +read_jitter=600 +stream_stall=25 +stream_stall_max=8 +scene=$ROOT/dv/tests/cases/ddm_three_targets.scene
// post: python3 $ROOT/dv/top/check_e2e.py $BUILD --detect 20:3 --detect 45:-6 --detect 91:0
--top-module tb_top
dv/common/sgr_tb_pkg.sv
dv/common/sgr_axi_mem_model.sv
dv/common/sgr_apb_host.sv
dv/common/sgr_xcvr_model.sv
dv/top/tb_top.sv
