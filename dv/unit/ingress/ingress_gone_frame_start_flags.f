// plusargs: +scenario=gone_start_flags
--top-module tb_ingress
dv/unit/ingress/tb_ingress.sv
