// pre: python3 $ROOT/dv/unit/range_fft/gen_fft_vectors.py lane $BUILD
// plusargs: +vectors=$BUILD
-GONE_PORT=1
--top-module tb_fft_lane
dv/unit/range_fft/tb_fft_lane.sv
