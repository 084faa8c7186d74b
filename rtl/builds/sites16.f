-F ../wk_pcu.f
-GNUM_SITES=16
