// plusargs: +seed=11 +cycles=40000 +inject_pct=3 +double_pct=40 +second_pct=50
--top-module tb_doppler_planes
dv/unit/doppler/tb_doppler_planes.sv
