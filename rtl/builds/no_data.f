-F ../lao.f
-GDATA_TAPS_EN=0
