--top-module tb_mem_port
dv/common/sgr_axi_mem_model.sv
dv/unit/mem_port/tb_mem_port.sv
// plusargs: +mode=tag_limit +seed=1
dv/formal/fv_mem_port_order_sva.sv
