// plusargs: +scenario=gone_abort
--top-module tb_ingress
dv/unit/ingress/tb_ingress.sv
