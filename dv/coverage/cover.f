+incdir+rtl/common
rtl/thb_pkg.sv
dv/coverage/thb_cover.sv
