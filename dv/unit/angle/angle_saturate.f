// pre: python3 $ROOT/dv/unit/angle/gen_angle_vectors.py --out $BUILD --vch 192 --seed 71 --frames 4 --dets 8 --scales 0,0,0x1,0 --amplitude 20000 --kinds full,target,noise,corner
// plusargs: +vectors=$BUILD +seed=71 +max_cycles=200000
--top-module tb_angle
dv/unit/angle/tb_angle.sv
