--top-module tb_axi_mem
dv/common/sgr_axi_mem_model.sv
dv/unit/axi_mem/tb_axi_mem.sv
