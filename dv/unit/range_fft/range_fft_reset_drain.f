// pre: python3 $ROOT/dv/unit/range_fft/gen_fft_vectors.py range $BUILD --pairs 8 --max-log2 10
// plusargs: +vectors=$BUILD +reset_chirp=8 +reset_beat=0 +resume_chirp=8
--top-module tb_range_fft
dv/unit/range_fft/tb_range_fft.sv
