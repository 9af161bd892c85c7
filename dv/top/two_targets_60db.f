// plusargs: +out=$BUILD +scenario=counted +scene=$ROOT/dv/tests/cases/two_targets_60db.scene +range_scale=3f +doppler_scale=f +power_shift=4
// post: python3 $ROOT/dv/top/check_e2e.py $BUILD --detect 103:10 --detect 42:13 --snr
--top-module tb_top
dv/common/sgr_tb_pkg.sv
dv/common/sgr_axi_mem_model.sv
dv/common/sgr_apb_host.sv
dv/common/sgr_xcvr_model.sv
dv/top/tb_top.sv
