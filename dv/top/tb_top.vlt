`verilator_config
// Cache arrays the ECC test flips bits in through VPI
public_flat_rw -module "fakeram7_256x256" -var "mem"
public_flat_rw -module "fakeram7_256x32" -var "mem"
public_flat_rw -module "fakeregfile_128x64" -var "mem"
public_flat_rw -module "thb_dcache_state" -var "valid_q"
// Clock gate outputs, which the test-enable test samples through VPI
public_flat_rw -module "thb_clock_gate" -var "clk_o"
// The block table's pool, which the lend test reads through VPI to time its faults
public_flat_rd -module "thb_blocks_list" -var "free_count_q"
public_flat_rd -module "thb_blocks_list" -var "ckpt_need_i"
public_flat_rd -module "thb_blocks_list" -var "gc_held_i"
public_flat_rd -module "thb_blocks_list" -var "pb_req_valid_i"
// Pool, GC and checkpoint states that +pool_trace prints
public_flat_rd -module "thb_blocks_list" -var "lent_q"
public_flat_rd -module "thb_blocks_list" -var "gc_claim_q"
public_flat_rd -module "thb_blocks" -var "full_o"
public_flat_rd -module "thb_ckpt" -var "state_q"
public_flat_rd -module "thb_ckpt" -var "attempt_q"
public_flat_rd -module "thb_gc" -var "state_q"
public_flat_rd -module "thb_gc" -var "pbn_q"
// GC's last poll answer, which aside_rebuild_list reads to pick a victim taken from a list above 0
public_flat_rd -module "thb_gc" -var "last_curpgs_q"
// The update engine's LUs and commits that +lu_trace prints
public_flat_rd -module "thb_top" -var "upd_lu_valid"
public_flat_rd -module "thb_top" -var "upd_lu_ready"
public_flat_rd -module "thb_top" -var "upd_lu"
public_flat_rd -module "thb_top" -var "upd_commit_valid"
public_flat_rd -module "thb_top" -var "upd_commit_ready"
public_flat_rd -module "thb_top" -var "commit"
// Whether the heap gave up its lists, which recover_heap_lists reads to tell that its case came about
public_flat_rd -module "thb_heap_seq" -var "broken_q"
// The heap's cache port, which heap_write_err watches to plant an error under one of its writes
public_flat_rd -module "thb_heap" -var "cache_req_valid_o"
public_flat_rd -module "thb_heap" -var "cache_req_ready_i"
public_flat_rd -module "thb_heap" -var "cache_req_o"
public_flat_rd -module "thb_heap" -var "cache_rsp_valid_i"
public_flat_rd -module "thb_heap" -var "cache_rsp_i"
