-f dv/models.f
-f rtl/thb_top.f
dv/top/tb_top.vlt
