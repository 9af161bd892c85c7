// plusargs: +scenario=gone_entries
--top-module tb_ingress
dv/unit/ingress/tb_ingress.sv
