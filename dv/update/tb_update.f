+incdir+rtl/common
rtl/thb_pkg.sv
-f rtl/common.f
-f dv/models.f
-f rtl/cache.f
-f rtl/heap.f
-f rtl/update.f
dv/update/tb_update_top.sv
formal/thb_update_cas_props.sv
formal/thb_update_cas_props_bind.sv
formal/thb_update_reloc_props.sv
formal/thb_update_reloc_props_bind.sv
