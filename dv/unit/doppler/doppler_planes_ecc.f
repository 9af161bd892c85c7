// plusargs: +seed=3 +cycles=40000 +inject_pct=3 +double_pct=40
--top-module tb_doppler_planes
dv/unit/doppler/tb_doppler_planes.sv
