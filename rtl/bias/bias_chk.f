rtl/bias/ak_bias_unit_chk.sv
rtl/bias/ak_bias_waiter_chk.sv
rtl/bias/ak_bias_mem_split_chk.sv
rtl/bias/ak_bias_bind.sv
