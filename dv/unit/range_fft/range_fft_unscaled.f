// pre: python3 $ROOT/dv/unit/range_fft/gen_fft_vectors.py range $BUILD --pairs 8 --max-log2 10 --unscaled
// plusargs: +vectors=$BUILD +stall=10
// post: python3 $ROOT/dv/unit/range_fft/check_energy.py $BUILD
--top-module tb_range_fft
dv/unit/range_fft/tb_range_fft.sv
