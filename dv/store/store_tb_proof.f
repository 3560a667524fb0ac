+define+AMP_CFG_PROOF
-f dv/store/store_tb.f
