+incdir+rtl/common
rtl/common/thb_secded_pkg.sv
rtl/common/thb_fifo.sv
rtl/common/thb_skid.sv
rtl/common/thb_rr_arb.sv
rtl/common/thb_secded_enc.sv
rtl/common/thb_secded_dec.sv
rtl/common/thb_ram_sp.sv
rtl/common/thb_ram_1r1w.sv
rtl/common/thb_clock_gate.sv
rtl/common/thb_test_mux.sv
rtl/common/thb_reset_sync.sv
