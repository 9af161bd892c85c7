// pre: python3 $ROOT/dv/unit/doppler/gen_doppler_vectors.py --out $BUILD --vch 192 --seed 84 --tone 1 --correction-clips --frame 1,7,0x3f,8,0,16970,8192 --frame 1,6,0x3f,8,0,12000
// plusargs: +vectors=$BUILD +seed=84 +max_cycles=300000
--top-module tb_doppler
dv/unit/doppler/tb_doppler.sv
dv/formal/fv_doppler_fill_sva.sv
dv/formal/fv_doppler_planes_sva.sv
dv/formal/fv_doppler_once_sva.sv
