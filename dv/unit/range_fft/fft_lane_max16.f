// pre: python3 $ROOT/dv/unit/range_fft/gen_fft_vectors.py lane $BUILD --max-log2 4
// plusargs: +vectors=$BUILD
-GMAX_LOG2=4
--top-module tb_fft_lane
dv/unit/range_fft/tb_fft_lane.sv
