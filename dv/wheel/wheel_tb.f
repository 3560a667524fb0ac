+incdir+dv/store
-f dv/wheel/wheel_rtl.f
dv/wheel/amp_mrt_wheel_tb.sv
