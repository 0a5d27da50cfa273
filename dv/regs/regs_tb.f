+incdir+rtl/common
rtl/thb_pkg.sv
-f rtl/common.f
-f rtl/regs.f
dv/regs/thb_regs_tb.sv
