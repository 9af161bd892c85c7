+define+SGR_RANGE_MAX=512
-f rtl/sgr_default.f
