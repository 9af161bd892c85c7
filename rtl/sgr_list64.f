+define+SGR_LIST_DEPTH=64
-f rtl/sgr_default.f
