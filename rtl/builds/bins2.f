-F ../wk_pcu.f
-GNUM_BINS=2
