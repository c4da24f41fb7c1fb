-f rtl/macros.f
rtl/pkg/ak_pkg.sv
rtl/common/ak_ram_pkg.sv
rtl/if/ak_alloc_if.sv
rtl/if/ak_mem_cmd_if.sv
rtl/if/ak_mem_cpl_if.sv
rtl/if/ak_amo_if.sv
rtl/if/ak_rsp_if.sv
rtl/if/ak_elog_if.sv
rtl/if/ak_filter_if.sv
rtl/if/ak_snoop_if.sv
rtl/if/ak_bias_if.sv
rtl/if/ak_bias_flip_if.sv
rtl/if/ak_bias_mem_if.sv
rtl/common/ak_ram_1r1w.sv
rtl/common/ak_fifo.sv
rtl/common/ak_rr_arb.sv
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
-f rtl/tracker/tracker.f
-f rtl/tracker/tracker_chk.f
dv/unit/tracker/tb_tracker.sv
