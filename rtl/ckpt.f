rtl/ckpt/thb_format.sv
rtl/ckpt/thb_ckpt.sv
