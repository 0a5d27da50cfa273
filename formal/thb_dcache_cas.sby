[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 13
cover: mode cover
cover: depth 14
timeout 540

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL --best-effort-hierarchy +incdir+rtl/common rtl/thb_pkg.sv rtl/common/thb_secded_pkg.sv -f rtl/cache.f --top thb_dcache_cas_formal thb_ram_sp_formal.sv thb_secded_formal.sv thb_dcache_cas_props.sv thb_dcache_cas_formal.sv
hierarchy -top thb_dcache_cas_formal
cutpoint t:thb_secded_flags*
hierarchy -top thb_dcache_cas_formal
flatten
prep -top thb_dcache_cas_formal
memory_map
~cover: techmap
setundef -anyseq
cover: chformal -assert -remove

[files]
rtl ../rtl
thb_ram_sp_formal.sv
thb_secded_formal.sv
thb_dcache_cas_props.sv
thb_dcache_cas_formal.sv
