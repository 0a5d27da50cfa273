+incdir+rtl/common
rtl/thb_pkg.sv
-f rtl/common.f
-f rtl/regs.f
-f rtl/fe.f
-f rtl/lookup.f
-f rtl/cache.f
rtl/top/thb_top.sv
