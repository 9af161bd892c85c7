// build: list64
// plusargs: +ddm
--top-module tb_pcloud
dv/unit/pcloud/tb_pcloud.sv
