+incdir+rtl/common
rtl/cache/thb_dcache_pkg.sv
rtl/cache/thb_dcache_state.sv
rtl/cache/thb_dcache_mshr.sv
rtl/cache/thb_dcache_park.sv
rtl/cache/thb_dcache_wb.sv
rtl/cache/thb_dcache_decide.sv
rtl/cache/thb_dcache_data.sv
rtl/cache/thb_dcache_barrier.sv
rtl/cache/thb_dcache_s0.sv
rtl/cache/thb_dcache_s1.sv
rtl/cache/thb_dcache.sv
rtl/cache/thb_axi_master.sv
