// pre: python3 $ROOT/dv/unit/range_fft/gen_fft_vectors.py lane $BUILD --max-log2 6
// plusargs: +vectors=$BUILD
-GMAX_LOG2=6
--top-module tb_fft_lane
dv/unit/range_fft/tb_fft_lane.sv
