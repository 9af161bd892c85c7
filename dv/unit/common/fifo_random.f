--top-module tb_sgr_fifo
dv/unit/common/sgr_fifo_bench.sv
dv/unit/common/tb_sgr_fifo.sv
