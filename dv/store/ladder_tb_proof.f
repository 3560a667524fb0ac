+define+AMP_CFG_PROOF
-f dv/store/ladder_tb.f
