// build: rx4
// pre: python3 $ROOT/dv/unit/doppler/gen_doppler_vectors.py --out $BUILD --vch 48 --seed 95 --frame 3,8,0xff,6,0,12000 --frame 2,7,0x7f,4,1,8000
// plusargs: +vectors=$BUILD +seed=95 +cfar_hold=30000 +cfar_hold_blocks +cfar_stall_pct=20 +max_cycles=300000
// post: python3 $ROOT/dv/unit/doppler/check_energy.py $BUILD 48
--top-module tb_doppler
dv/unit/doppler/tb_doppler.sv
dv/formal/fv_doppler_fill_sva.sv
dv/formal/fv_doppler_planes_sva.sv
dv/formal/fv_doppler_once_sva.sv
