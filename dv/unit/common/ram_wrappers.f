--top-module tb_sgr_ram
dv/unit/common/tb_sgr_ram.sv
