rtl/regs/ak_regs.sv
