// plusargs: +scenario=late
--top-module tb_ingress
dv/unit/ingress/tb_ingress.sv
