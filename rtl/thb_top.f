+incdir+rtl/common
rtl/thb_pkg.sv
-f rtl/common.f
-f rtl/regs.f
-f rtl/fe.f
-f rtl/lookup.f
-f rtl/cache.f
-f rtl/heap.f
-f rtl/update.f
-f rtl/packer.f
-f rtl/blocks.f
-f rtl/flash.f
-f rtl/ckpt.f
-f rtl/gc.f
-f rtl/scrub.f
rtl/top/thb_bg_arb.sv
rtl/top/thb_top.sv
