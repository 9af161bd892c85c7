// build: rx8
// pre: python3 $ROOT/dv/unit/angle/gen_angle_vectors.py --out $BUILD --vch 96 --seed 31 --frames 4 --dets 10 --empty-frame 1
// plusargs: +vectors=$BUILD +seed=31 +max_cycles=200000 +rec_stall_pct=60 +lat_min=100 +lat_max=300
// post: python3 $ROOT/dv/unit/angle/check_energy.py $BUILD
--top-module tb_angle
dv/unit/angle/tb_angle.sv
