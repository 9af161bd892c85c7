// post: cd $ROOT/dv/model && timeout 600 python3 -B -m sgr_model repair-tdm
--top-module tb_model_selftest
dv/unit/model/tb_model_selftest.sv
