-F ../wk_pcu.f
