// build: rx4
// pre: python3 $ROOT/dv/unit/doppler/gen_doppler_vectors.py --out $BUILD --vch 48 --seed 41 --frame 4,5,0x1f,3,0,10000 --frame 2,8,0xff,6,1,9000 --frame 3,6,0x00,0,1,30000 --frame 3,5,0x15,0,0,4000
// plusargs: +vectors=$BUILD +seed=41 +inject_err +max_cycles=300000
// post: python3 $ROOT/dv/unit/doppler/check_energy.py $BUILD 48
--top-module tb_doppler
dv/unit/doppler/tb_doppler.sv
dv/formal/fv_doppler_fill_sva.sv
dv/formal/fv_doppler_planes_sva.sv
dv/formal/fv_doppler_once_sva.sv
