// pre: python3 $ROOT/dv/unit/doppler/gen_doppler_vectors.py --out $BUILD --vch 192 --seed 61 --frame 4,6,0x3f,4,0,8000 --frame 2,6,0x3f,4,0,8000
// plusargs: +vectors=$BUILD +seed=61 +cfar_hold=60000 +cfar_stall_pct=20 +max_cycles=400000
--top-module tb_doppler
dv/unit/doppler/tb_doppler.sv
dv/formal/fv_doppler_fill_sva.sv
dv/formal/fv_doppler_planes_sva.sv
dv/formal/fv_doppler_once_sva.sv
