rtl/ckpt/thb_format.sv
rtl/ckpt/thb_ckpt_log.sv
rtl/ckpt/thb_ckpt_release.sv
rtl/ckpt/thb_ckpt.sv
rtl/ckpt/thb_recover_stream.sv
rtl/ckpt/thb_recover_scan.sv
rtl/ckpt/thb_recover_place.sv
rtl/ckpt/thb_recover_replay.sv
rtl/ckpt/thb_recover_load.sv
rtl/ckpt/thb_recover.sv
