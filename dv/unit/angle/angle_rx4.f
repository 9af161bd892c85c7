// build: rx4
// pre: python3 $ROOT/dv/unit/angle/gen_angle_vectors.py --out $BUILD --vch 48 --seed 23 --frames 4 --dets 10 --axi-error-frame 2
// plusargs: +vectors=$BUILD +seed=23 +max_cycles=200000
// post: python3 $ROOT/dv/unit/angle/check_energy.py $BUILD
--top-module tb_angle
dv/unit/angle/tb_angle.sv
