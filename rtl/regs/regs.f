rtl/regs/kd_regs.sv
