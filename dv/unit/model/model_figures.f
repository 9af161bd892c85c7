// post: cd $ROOT/dv/model && timeout 900 python3 -B -m sgr_model figures
--top-module tb_model_selftest
dv/unit/model/tb_model_selftest.sv
