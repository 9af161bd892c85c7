// build: list64
--top-module tb_pcloud
dv/unit/pcloud/tb_pcloud.sv
