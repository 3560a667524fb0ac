+define+AMP_CFG_PROOF
-f dv/walk/walk_tb.f
