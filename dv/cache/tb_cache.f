+incdir+rtl/common
rtl/thb_pkg.sv
-f rtl/common.f
-f dv/models.f
-f rtl/cache.f
dv/cache/tb_cache_top.sv
formal/thb_dcache_cas_props.sv
formal/thb_dcache_cas_props_bind.sv
