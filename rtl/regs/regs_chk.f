rtl/regs/ak_regs_chk.sv
rtl/regs/ak_regs_bind.sv
