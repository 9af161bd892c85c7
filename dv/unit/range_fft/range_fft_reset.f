// pre: python3 $ROOT/dv/unit/range_fft/gen_fft_vectors.py range $BUILD --pairs 8 --max-log2 10
// plusargs: +vectors=$BUILD +stall=30 +reset_chirp=3 +reset_beat=4100 +resume_chirp=5
--top-module tb_range_fft
dv/unit/range_fft/tb_range_fft.sv
