// pre: python3 $ROOT/dv/unit/doppler/gen_doppler_vectors.py --out $BUILD --vch 192 --seed 306 --frame 2,7,0xff,6,0,12000 --frame 4,7,0xff,6,0,12000 --frame 2,6,0x3f,4,1,9000,171 --frame 3,6,0x3f,5,0,9000 --frame 2,7,0xff,6,0,12000 --ddm 1:4,3:3 --compressed 0,3
// plusargs: +vectors=$BUILD +seed=306 +stall_pct=10 +max_cycles=500000
--top-module tb_doppler
dv/unit/doppler/tb_doppler.sv
dv/formal/fv_doppler_fill_sva.sv
dv/formal/fv_doppler_planes_sva.sv
dv/formal/fv_doppler_once_sva.sv
