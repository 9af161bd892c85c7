// build: rx4
// plusargs: +scenario=ddm
--top-module tb_ingress
dv/unit/ingress/tb_ingress.sv
