// build: rx8
// plusargs: +scenario=both
--top-module tb_ingress
dv/unit/ingress/tb_ingress.sv
