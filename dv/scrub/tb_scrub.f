+incdir+rtl/common
rtl/thb_pkg.sv
-f rtl/common.f
-f rtl/scrub.f
dv/scrub/thb_scrub_tb.sv
