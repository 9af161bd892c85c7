// build: rx8
// pre: python3 $ROOT/dv/unit/angle/gen_angle_vectors.py --out $BUILD --vch 96 --seed 109 --frames 4 --dets 10 --loops 6,7 --ddm 1,1 --bands 3,3 --tx-enable 0x07f,0xe0f --tx-band 0123456ffff0,650100000247 --compress 1,0
// plusargs: +vectors=$BUILD +seed=109 +max_cycles=200000 +rec_stall_pct=60
// post: python3 $ROOT/dv/unit/angle/check_energy.py $BUILD
--top-module tb_angle
dv/unit/angle/tb_angle.sv
