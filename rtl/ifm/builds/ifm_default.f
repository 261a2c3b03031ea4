-F ../ifm.f
-GNUM_NOTCH=4
-GLOOKAHEAD=128
