[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12
timeout 540

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL -f rtl/thb_fe.f --top thb_fe_lock_formal -G HostIds=4 -G BgIds=2 -G KeyW=1 thb_fe_lock_props.sv thb_fe_lock_inv.sv thb_fe_lock_formal.sv
prep -top thb_fe_lock_formal
memory_map
opt -fast
prove: chformal -assert -remove c:*grant_progress_a
cover: chformal -assert -remove c:*_a c:*lemma_* %u

[files]
rtl ../rtl
thb_fe_lock_props.sv
thb_fe_lock_inv.sv
thb_fe_lock_formal.sv
