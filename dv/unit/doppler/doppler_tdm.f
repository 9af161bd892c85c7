// pre: python3 $ROOT/dv/unit/doppler/gen_doppler_vectors.py --out $BUILD --vch 192 --seed 81 --frame 2,7,0xff,6,0,12000,43 --frame 2,5,0x1f,4,1,8000,171 --frame 1,8,0xff,8,0,30000,40000 --frame 2,6,0x3f,5,0,6000
// plusargs: +vectors=$BUILD +seed=81 +max_cycles=400000
// post: python3 $ROOT/dv/unit/doppler/check_energy.py $BUILD 192
--top-module tb_doppler
dv/unit/doppler/tb_doppler.sv
dv/formal/fv_doppler_fill_sva.sv
dv/formal/fv_doppler_planes_sva.sv
dv/formal/fv_doppler_once_sva.sv
