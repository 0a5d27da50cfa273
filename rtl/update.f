rtl/update/thb_update_pkg.sv
rtl/update/thb_update_prio.sv
rtl/update/thb_update_decode.sv
rtl/update/thb_update_ppa.sv
rtl/update/thb_update_xlate.sv
rtl/update/thb_update_walk.sv
rtl/update/thb_update_final.sv
rtl/update/thb_update_size.sv
rtl/update/thb_update_layout.sv
rtl/update/thb_update_emit.sv
rtl/update/thb_update_finish.sv
rtl/update/thb_update_queue.sv
rtl/update/thb_update_inputs.sv
rtl/update/thb_update_intake.sv
rtl/update/thb_update_seq.sv
rtl/update/thb_update_creq.sv
rtl/update/thb_update_group.sv
rtl/update/thb_update.sv
