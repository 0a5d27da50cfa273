+incdir+rtl/common
rtl/thb_pkg.sv
-f rtl/common.f
-f dv/models.f
-f rtl/ckpt.f
