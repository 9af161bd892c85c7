--top-module tb_sgr_cmul
dv/unit/common/sgr_cmul_bench.sv
dv/unit/common/tb_sgr_cmul.sv
