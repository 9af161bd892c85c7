// build: rx8
// plusargs: +scenario=skew
--top-module tb_ingress
dv/unit/ingress/tb_ingress.sv
