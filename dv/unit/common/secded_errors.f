--top-module tb_sgr_secded
dv/unit/common/sgr_secded_bench.sv
dv/unit/common/tb_sgr_secded.sv
