// pre: python3 $ROOT/dv/unit/doppler/gen_doppler_vectors.py --out $BUILD --vch 192 --seed 11 --frame 2,7,0xff,6,0,12000 --frame 2,6,0x55,2,1,3000 --frame 2,7,0xff,6,0,12000
// plusargs: +vectors=$BUILD +seed=11 +max_cycles=400000
// post: python3 $ROOT/dv/unit/doppler/check_energy.py $BUILD 192
--top-module tb_doppler
dv/unit/doppler/tb_doppler.sv
dv/formal/fv_doppler_fill_sva.sv
dv/formal/fv_doppler_planes_sva.sv
dv/formal/fv_doppler_once_sva.sv
