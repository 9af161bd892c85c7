+define+SGR_NUM_RX=4
-f rtl/sgr_default.f
