+define+AMP_CFG_PNR
-f dv/store/store_tb.f
