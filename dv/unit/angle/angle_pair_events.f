// pre: python3 $ROOT/dv/unit/angle/gen_angle_vectors.py --out $BUILD --vch 192 --seed 59 --frames 2 --dets 10 --kinds full --scales 0,0,0x3f,0xf --axi-error-frame 1 --axi-error-detection 0
// plusargs: +vectors=$BUILD +seed=59 +max_cycles=200000 +pair_events +min_paired=1
// post: python3 $ROOT/dv/unit/angle/check_energy.py $BUILD
--top-module tb_angle
dv/unit/angle/tb_angle.sv
