rtl/gc/thb_gc_pkg.sv
rtl/gc/thb_gc_reads.sv
rtl/gc/thb_gc_lookup.sv
rtl/gc/thb_gc_aside.sv
rtl/gc/thb_gc.sv
+incdir+rtl/common
