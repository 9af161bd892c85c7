// build: list64
// pre: python3 -B $ROOT/dv/unit/cfar/gen_cfar.py $BUILD 64 ddm
// plusargs: +dir=$BUILD
--top-module tb_cfar_list
dv/unit/cfar/tb_cfar_list.sv
