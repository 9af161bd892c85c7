// plusargs: +scenario=gone_two_grants
--top-module tb_ingress
dv/unit/ingress/tb_ingress.sv
