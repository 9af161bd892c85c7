// pre: python3 $ROOT/dv/unit/doppler/gen_doppler_vectors.py --out $BUILD --vch 192 --seed 301 --frame 4,7,0xff,6,0,12000 --frame 5,6,0x3f,4,1,9000 --frame 3,7,0x7f,5,0,6000 --ddm 0:4,1:2,2:3
// plusargs: +vectors=$BUILD +seed=301 +stall_pct=15 +max_cycles=400000
--top-module tb_doppler
dv/unit/doppler/tb_doppler.sv
dv/formal/fv_doppler_fill_sva.sv
dv/formal/fv_doppler_planes_sva.sv
dv/formal/fv_doppler_once_sva.sv
