// plusargs: +scenario=ddm_ports
--top-module tb_ingress
dv/unit/ingress/tb_ingress.sv
