+incdir+rtl/common
rtl/thb_pkg.sv
-f rtl/common.f
-f rtl/packer.f
dv/packer/thb_packer_tb.sv
