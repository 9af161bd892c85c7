// pre: python3 $ROOT/dv/unit/angle/gen_angle_vectors.py --out $BUILD --vch 192 --seed 127 --frames 2 --dets 8 --loops 7,7 --ddm 1,1 --bands 4,4 --ambig-shift 0,31 --tx-enable 0xfff,0x001 --tx-band 0123456789ab,000000000000 --ddm-kinds tie,tie,zero,tie/full,zero,noise,target
// plusargs: +vectors=$BUILD +seed=127 +max_cycles=100000
--top-module tb_angle
dv/unit/angle/tb_angle.sv
