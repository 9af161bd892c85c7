// pre: python3 $ROOT/dv/unit/angle/gen_angle_vectors.py --out $BUILD --vch 192 --seed 131 --frames 1 --dets 48 --wm-step 0 --loops 8,8 --ddm 1,1 --bands 4,4
// plusargs: +vectors=$BUILD +seed=131 +req_stall_pct=0 +resp_idle_pct=0 +rec_stall_pct=0 +det_gap_pct=0 +lat_min=54 +lat_max=80 +rate_limit=512 +max_cycles=100000
--top-module tb_angle
dv/unit/angle/tb_angle.sv
