// pre: python3 $ROOT/dv/unit/angle/gen_angle_vectors.py --out $BUILD --vch 192 --seed 11 --frames 5 --dets 8 --axi-error-frame 1 --empty-frame 2
// plusargs: +vectors=$BUILD +seed=11 +max_cycles=200000 +min_held=4 +rec_block_period=7000 +rec_block_len=2500
// post: python3 $ROOT/dv/unit/angle/check_energy.py $BUILD
--top-module tb_angle
dv/unit/angle/tb_angle.sv
