// pre: python3 $ROOT/dv/unit/angle/gen_angle_vectors.py --out $BUILD --vch 192 --seed 137 --frames 6 --dets 8 --loops 5,7 --ddm 0,1 --bands 4,4 --tx-enable 0xfff,0xdff --tx-band 000000000000,0123456789ab --compress 1,0 --axi-error-frame 3
// plusargs: +vectors=$BUILD +seed=137 +max_cycles=300000 +min_held=4
// post: python3 $ROOT/dv/unit/angle/check_energy.py $BUILD
--top-module tb_angle
dv/unit/angle/tb_angle.sv
