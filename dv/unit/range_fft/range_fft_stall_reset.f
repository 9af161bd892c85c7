// build: range256
// pre: python3 $ROOT/dv/unit/range_fft/gen_fft_vectors.py range $BUILD --pairs 8 --max-log2 8
// plusargs: +vectors=$BUILD +pattern +reset_chirp=4 +reset_beat=777 +resume_chirp=5
--top-module tb_range_fft
dv/unit/range_fft/tb_range_fft.sv
