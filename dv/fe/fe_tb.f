+incdir+rtl/common
rtl/thb_pkg.sv
-f rtl/common.f
-f rtl/fe.f
dv/fe/thb_fe_tb.sv
