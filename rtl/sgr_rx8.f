+define+SGR_NUM_RX=8
-f rtl/sgr_default.f
