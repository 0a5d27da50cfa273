+incdir+rtl/common
rtl/thb_pkg.sv
-f rtl/common.f
-f rtl/gc.f
dv/gc/thb_gc_tb.sv
