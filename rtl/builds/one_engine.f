-F ../lao.f
-GNUM_ENGINES=1
