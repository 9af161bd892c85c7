// pre: python3 $ROOT/dv/unit/angle/gen_angle_vectors.py --out $BUILD --vch 192 --seed 47 --frames 6 --dets 9 --wm-step 0 --axi-error-frame 4
// plusargs: +vectors=$BUILD +seed=47 +max_cycles=400000 +det_gap_pct=0 +rec_stall_pct=10 +rec_block_period=9000 +rec_block_len=6000
// post: python3 $ROOT/dv/unit/angle/check_energy.py $BUILD
--top-module tb_angle
dv/unit/angle/tb_angle.sv
