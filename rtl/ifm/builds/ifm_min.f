-F ../ifm.f
-GNUM_NOTCH=1
-GLOOKAHEAD=16
