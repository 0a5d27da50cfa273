[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 11
timeout 540

[engines]
smtbmc bitwuzla

[script]
read_verilog -lib ICGx1_ASAP7_75t_R.v
read_slang -D FORMAL +incdir+rtl/common rtl/thb_pkg.sv -f rtl/common.f -f rtl/heap.f --top thb_heap_formal thb_heap_alloc_props.sv thb_heap_formal.sv
hierarchy -top thb_heap_formal
proc
flatten
memory -nomap
memory_map thb_heap_formal/r:MEMID=*u_heap*
opt_clean
dffunmap
select thb_heap_formal
write_rtlil -selected gated.il
select -clear
exec -expect-return 0 -- python3 ungate.py ICGx1_ASAP7_75t_R gated.il ungated.il
design -reset
read_rtlil ungated.il
prep -top thb_heap_formal
cover: chformal -assert -remove

[files]
rtl ../rtl
ICGx1_ASAP7_75t_R.v
ungate.py
thb_heap_alloc_props.sv
thb_heap_formal.sv
