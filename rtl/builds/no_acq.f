-F ../lao.f
-GACQ_EN=0
