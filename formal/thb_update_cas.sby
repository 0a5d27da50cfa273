[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 23
cover: mode cover
cover: depth 24
timeout 540

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_verilog -lib ICGx1_ASAP7_75t_R.v
read_slang -D FORMAL --best-effort-hierarchy +incdir+rtl/common rtl/thb_pkg.sv -f rtl/common.f -f dv/models.f -f rtl/update.f --top thb_update_cas_formal thb_update_cas_props.sv thb_update_cas_formal.sv
hierarchy -top thb_update_cas_formal
cutpoint t:thb_update_decode* t:thb_update_walk* t:thb_update_final* t:thb_update_layout* t:thb_update_emit* t:thb_update_finish* t:thb_ram_1r1w*
hierarchy -top thb_update_cas_formal
proc
flatten
memory_map
opt_clean
dffunmap
select thb_update_cas_formal
write_rtlil -selected gated.il
select -clear
exec -expect-return 0 -- python3 ungate.py ICGx1_ASAP7_75t_R gated.il ungated.il
design -reset
read_rtlil ungated.il
prep -top thb_update_cas_formal
cover: chformal -assert -remove

[files]
rtl ../rtl
dv ../dv
ICGx1_ASAP7_75t_R.v
ungate.py
thb_update_cas_props.sv
thb_update_cas_formal.sv
