rtl/ckpt/thb_format.sv
