// plusargs: +scenario=gone_raise
--top-module tb_ingress
dv/unit/ingress/tb_ingress.sv
