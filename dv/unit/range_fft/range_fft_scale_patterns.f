// build: rx4
// pre: python3 $ROOT/dv/unit/range_fft/gen_fft_vectors.py range $BUILD --pairs 2 --max-log2 10 --every-scale
// plusargs: +vectors=$BUILD +no_dump
--top-module tb_range_fft
dv/unit/range_fft/tb_range_fft.sv
