-F ../wk_pcu.f
-GNUM_CORES=4
-GNUM_SITES=1
-GNUM_BINS=2
