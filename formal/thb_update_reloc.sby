[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 18
cover: mode cover
cover: depth 18
timeout 540

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL +incdir+rtl/common rtl/thb_pkg.sv -f rtl/common.f -f rtl/update.f --top thb_update_reloc_formal thb_update_reloc_props.sv thb_update_reloc_formal.sv
prep -top thb_update_reloc_formal
cover: chformal -assert -remove

[files]
rtl ../rtl
thb_update_reloc_props.sv
thb_update_reloc_formal.sv
