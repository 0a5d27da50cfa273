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
