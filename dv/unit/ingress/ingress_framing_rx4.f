// build: rx4
// plusargs: +scenario=framing
--top-module tb_ingress
dv/unit/ingress/tb_ingress.sv
