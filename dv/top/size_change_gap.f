// plusargs: +out=$BUILD +scenario=size_gap +scene=$ROOT/dv/tests/cases/near_targets.scene +max_cycles=16000000
// plusargs: +gap_sizes=128,1024,256,1024,512 +gap_periods=1024,8192,5120,8192,4096
// post: python3 $ROOT/dv/top/check_e2e.py $BUILD
--top-module tb_top
dv/common/sgr_tb_pkg.sv
dv/common/sgr_axi_mem_model.sv
dv/common/sgr_apb_host.sv
dv/common/sgr_xcvr_model.sv
dv/top/tb_top.sv
