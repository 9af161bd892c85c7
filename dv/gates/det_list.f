--top-module tb_gates_det_list
dv/gates/tb_gates_det_list.sv
