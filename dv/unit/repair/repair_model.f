// pre: python3 -B $ROOT/dv/unit/repair/gen_repair.py $BUILD 16 1024
// plusargs: +dir=$BUILD
--top-module tb_repair_model
dv/unit/repair/tb_repair_model.sv
