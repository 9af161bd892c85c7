// plusargs: +out=$BUILD +scene=$ROOT/dv/tests/cases/three_targets.scene
// post: python3 $ROOT/dv/top/check_xcvr.py $BUILD --scene $ROOT/dv/tests/cases/three_targets.scene
--top-module tb_xcvr
dv/common/sgr_tb_pkg.sv
dv/common/sgr_xcvr_model.sv
dv/top/tb_xcvr.sv
