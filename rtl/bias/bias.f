rtl/bias/ak_bias_pkg.sv
rtl/bias/ak_bias_cache.sv
rtl/bias/ak_bias_fill.sv
rtl/bias/ak_bias_rewrite.sv
rtl/bias/ak_bias_lock.sv
rtl/bias/ak_bias_hot.sv
rtl/bias/ak_bias_decide.sv
rtl/bias/ak_bias_seq.sv
rtl/bias/ak_bias_clear.sv
rtl/bias/ak_bias_unit.sv
rtl/bias/ak_bias_mem_split.sv
