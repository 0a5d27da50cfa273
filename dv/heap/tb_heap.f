+incdir+rtl/common
rtl/thb_pkg.sv
-f rtl/common.f
-f dv/models.f
-f rtl/cache.f
-f rtl/heap.f
dv/heap/tb_heap_top.sv
formal/thb_heap_alloc_props.sv
formal/thb_heap_alloc_props_bind.sv
