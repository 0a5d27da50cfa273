[tasks]
simple
order
cover

[options]
simple: mode bmc
order: mode bmc
cover: mode cover
simple: depth 9
order: depth 9
cover: depth 12
timeout 540

[engines]
simple: abc bmc3
order: abc bmc3
cover: smtbmc yices

[script]
read_verilog -lib ICGx1_ASAP7_75t_R.v
read_slang -D FORMAL -f rtl/thb_fe.f --top thb_fe_formal thb_fe_props.sv thb_fe_formal.sv
hierarchy -top thb_fe_formal
proc
flatten
memory_map
opt_clean
dffunmap
select thb_fe_formal
write_rtlil -selected gated.il
select -clear
exec -expect-return 0 -- python3 ungate.py ICGx1_ASAP7_75t_R gated.il ungated.il
design -reset
read_rtlil ungated.il
prep -top thb_fe_formal
simple: chformal -assert -remove c:*_a c:*excl_no_reader_a c:*excl_one_holder_a %u c:*lookup_not_excl_a %u c:*lookup_after_markers_a %u c:*host_lu_after_writes_a %u c:*rsp_after_result_a %u c:*lookup_progress_a %u %i
order: chformal -assert -remove c:*_a c:*excl_no_reader_a c:*excl_one_holder_a %u c:*lookup_not_excl_a %u c:*lookup_after_markers_a %u c:*host_lu_after_writes_a %u c:*rsp_after_result_a %u %d
cover: chformal -assert -remove c:*_a

[files]
rtl ../rtl
ICGx1_ASAP7_75t_R.v
ungate.py
thb_fe_props.sv
thb_fe_formal.sv
