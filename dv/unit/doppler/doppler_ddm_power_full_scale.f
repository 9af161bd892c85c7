// pre: python3 $ROOT/dv/unit/doppler/gen_doppler_vectors.py --out $BUILD --vch 192 --seed 305 --band-tones --frame 3,7,0x3f,0,0,32000 --frame 3,7,0x1f,0,0,32000 --frame 3,7,0x3f,3,0,32000 --frame 3,7,0x3f,0,0,32000 --ddm 0:2,1:4,2:2,3:3 --saturated 0,1
// plusargs: +vectors=$BUILD +seed=305 +stall_pct=10 +max_cycles=300000
--top-module tb_doppler
dv/unit/doppler/tb_doppler.sv
dv/formal/fv_doppler_fill_sva.sv
dv/formal/fv_doppler_planes_sva.sv
dv/formal/fv_doppler_once_sva.sv
