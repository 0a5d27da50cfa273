rtl/regs/thb_timers.sv
rtl/regs/thb_regs.sv
