// pre: python3 $ROOT/dv/unit/angle/gen_angle_vectors.py --out $BUILD --vch 192 --seed 101 --frames 4 --dets 10 --loops 7,8 --ddm 1,1 --bands 4,4 --tx-band 0123456789ab,3a1c9e5f7d20 --axi-error-frame 2
// plusargs: +vectors=$BUILD +seed=101 +max_cycles=200000
// post: python3 $ROOT/dv/unit/angle/check_energy.py $BUILD
--top-module tb_angle
dv/unit/angle/tb_angle.sv
