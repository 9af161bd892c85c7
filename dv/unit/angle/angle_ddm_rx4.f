// build: rx4
// pre: python3 $ROOT/dv/unit/angle/gen_angle_vectors.py --out $BUILD --vch 48 --seed 107 --frames 4 --dets 10 --loops 5,6 --ddm 1,1 --bands 2,2 --tx-enable 0x007,0x890 --tx-band 210000000000,0000200030f1 --compress 0,1 --axi-error-frame 3
// plusargs: +vectors=$BUILD +seed=107 +max_cycles=200000
// post: python3 $ROOT/dv/unit/angle/check_energy.py $BUILD
--top-module tb_angle
dv/unit/angle/tb_angle.sv
