--top-module tb_repair
dv/unit/repair/tb_repair.sv
