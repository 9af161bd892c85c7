// pre: python3 $ROOT/dv/unit/doppler/gen_doppler_vectors.py --out $BUILD --vch 192 --seed 307 --frame 5,7,0xff,6,0,12000 --ddm 0:4
// plusargs: +vectors=$BUILD +seed=307 +rd_lat_min=38 +rd_lat_max=70 +stall_pct=10 +cfar_stall_pct=50 +perf_pct=3 +max_cycles=300000
--top-module tb_doppler
dv/unit/doppler/tb_doppler.sv
dv/formal/fv_doppler_fill_sva.sv
dv/formal/fv_doppler_planes_sva.sv
dv/formal/fv_doppler_once_sva.sv
