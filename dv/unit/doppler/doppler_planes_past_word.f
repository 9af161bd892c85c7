// plusargs: +seed=17 +cycles=30000 +inject_pct=3 +double_pct=40 +block_pct=50 +second_pct=50 +past_pct=30 +past_word
--top-module tb_doppler_planes
dv/unit/doppler/tb_doppler_planes.sv
