// build: rx4
// pre: python3 $ROOT/dv/unit/doppler/gen_doppler_vectors.py --out $BUILD --vch 48 --seed 93 --frame 3,6,0x3f,4,0,10000 --frame 2,7,0x7f,4,1,8000 --frame 2,5,0x1f,2,0,6000
// plusargs: +vectors=$BUILD +seed=93 +ecc_shots=12 +stall_pct=15 +max_cycles=300000
// post: python3 $ROOT/dv/unit/doppler/check_energy.py $BUILD 48
--top-module tb_doppler
dv/unit/doppler/tb_doppler.sv
dv/formal/fv_doppler_fill_sva.sv
dv/formal/fv_doppler_planes_sva.sv
dv/formal/fv_doppler_once_sva.sv
