// plusargs: +seed=13 +cycles=40000 +inject_pct=3 +double_pct=40 +block_pct=50 +second_pct=50
--top-module tb_doppler_planes
dv/unit/doppler/tb_doppler_planes.sv
