--top-module tb_sgr_skid
dv/unit/common/tb_sgr_skid.sv
