// pre: python3 $ROOT/dv/unit/angle/gen_angle_vectors.py --out $BUILD --vch 192 --seed 103 --frames 4 --dets 10 --loops 7,6 --ddm 1,1 --bands 4,3 --tx-enable 0xfff,0x0bf --tx-band 0123456789ab,456013f7ffff --compress 1,1 --bad-exponent-frame 1
// plusargs: +vectors=$BUILD +seed=103 +max_cycles=200000 +req_stall_pct=0 +resp_idle_pct=0 +lat_min=20 +lat_max=40 +min_back_to_back=100
// post: python3 $ROOT/dv/unit/angle/check_energy.py $BUILD
--top-module tb_angle
dv/unit/angle/tb_angle.sv
