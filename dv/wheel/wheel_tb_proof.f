+define+AMP_CFG_PROOF
-f dv/wheel/wheel_tb.f
