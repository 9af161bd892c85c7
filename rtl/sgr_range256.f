+define+SGR_RANGE_MAX=256
-f rtl/sgr_default.f
