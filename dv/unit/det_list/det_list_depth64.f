// build: list64
--top-module tb_det_list
dv/unit/det_list/tb_det_list.sv
