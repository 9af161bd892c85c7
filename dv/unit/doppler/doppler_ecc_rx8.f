// build: rx8
// pre: python3 $ROOT/dv/unit/doppler/gen_doppler_vectors.py --out $BUILD --vch 96 --seed 94 --frame 2,6,0x3f,5,0,10000 --frame 2,7,0xff,3,1,6000 --frame 2,5,0x1f,2,0,6000
// plusargs: +vectors=$BUILD +seed=94 +ecc_shots=12 +max_cycles=300000
// post: python3 $ROOT/dv/unit/doppler/check_energy.py $BUILD 96
--top-module tb_doppler
dv/unit/doppler/tb_doppler.sv
dv/formal/fv_doppler_fill_sva.sv
dv/formal/fv_doppler_planes_sva.sv
dv/formal/fv_doppler_once_sva.sv
