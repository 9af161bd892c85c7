// post: cd $ROOT/dv/model && timeout 600 python3 -B -m sgr_model figures --ddm-bands 4 --range-scale 0xff --doppler-scale 0x0f
--top-module tb_model_selftest
dv/unit/model/tb_model_selftest.sv
