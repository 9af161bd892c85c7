// plusargs: +scenario=late_stream
--top-module tb_ingress
dv/unit/ingress/tb_ingress.sv
