+define+AMP_CFG_PNR
-f dv/walk/walk_tb.f
