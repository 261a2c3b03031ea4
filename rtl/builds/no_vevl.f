-F ../lao.f
-GVEVL_TAPS_EN=0
