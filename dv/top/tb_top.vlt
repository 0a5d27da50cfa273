`verilator_config
// Cache arrays the ECC test flips bits in through VPI
public_flat_rw -module "fakeram7_256x256" -var "mem"
public_flat_rw -module "fakeram7_256x32" -var "mem"
public_flat_rw -module "fakeregfile_128x64" -var "mem"
public_flat_rw -module "thb_dcache_state" -var "valid_q"
// Clock gate outputs, which the test-enable test samples through VPI
public_flat_rw -module "thb_clock_gate" -var "clk_o"
