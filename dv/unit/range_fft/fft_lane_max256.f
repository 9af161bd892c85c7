// pre: python3 $ROOT/dv/unit/range_fft/gen_fft_vectors.py lane $BUILD --max-log2 8
// plusargs: +vectors=$BUILD
-GMAX_LOG2=8
--top-module tb_fft_lane
dv/unit/range_fft/tb_fft_lane.sv
