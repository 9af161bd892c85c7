// build: rx8
// pre: python3 $ROOT/dv/unit/doppler/gen_doppler_vectors.py --out $BUILD --vch 96 --seed 304 --frame 4,5,0x1f,3,0,10000 --frame 4,5,0x1f,2,1,8000 --frame 3,5,0x1f,4,0,9000 --ddm 0:2,1:2,2:2 --compressed 1
// plusargs: +vectors=$BUILD +seed=304 +stall_pct=0 +wb_full_rate +max_cycles=300000
--top-module tb_doppler
dv/unit/doppler/tb_doppler.sv
dv/formal/fv_doppler_fill_sva.sv
dv/formal/fv_doppler_planes_sva.sv
dv/formal/fv_doppler_once_sva.sv
