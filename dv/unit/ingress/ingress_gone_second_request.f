// plusargs: +scenario=gone_second_request
--top-module tb_ingress
dv/unit/ingress/tb_ingress.sv
