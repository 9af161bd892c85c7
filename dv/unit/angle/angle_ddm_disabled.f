// pre: python3 $ROOT/dv/unit/angle/gen_angle_vectors.py --out $BUILD --vch 192 --seed 113 --frames 4 --dets 8 --loops 6,6 --ddm 1,1 --bands 3,2 --tx-enable 0x0a5,0x910 --tx-band 716250430000,100020001000 --shared-disabled --ddm-kinds target,pair,noise,full
// plusargs: +vectors=$BUILD +seed=113 +max_cycles=200000
// post: python3 $ROOT/dv/unit/angle/check_energy.py $BUILD
--top-module tb_angle
dv/unit/angle/tb_angle.sv
