-F ../wk_pcu.f
-GNUM_CORES=4
