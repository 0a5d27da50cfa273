rtl/regs/thb_regs.sv
