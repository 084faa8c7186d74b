-F ../wk_pcu.f
-GNUM_SOCKETS=2
