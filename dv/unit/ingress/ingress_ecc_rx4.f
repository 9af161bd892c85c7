// build: rx4
// plusargs: +scenario=ecc
--top-module tb_ingress
dv/unit/ingress/tb_ingress.sv
