+define+AMP_CFG_PNR
-f dv/store/ladder_tb.f
