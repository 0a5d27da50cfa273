+incdir+rtl/common
rtl/thb_pkg.sv
-f rtl/common.f
-f dv/models.f
-f rtl/cache.f
-f rtl/blocks.f
dv/blocks/tb_blocks_top.sv
