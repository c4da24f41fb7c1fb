rtl/pkg/ak_pkg.sv
rtl/common/ak_ram_pkg.sv
rtl/if/ak_snoop_if.sv
rtl/if/ak_setinv_if.sv
rtl/if/ak_filter_if.sv
rtl/if/ak_bisnp_if.sv
rtl/if/ak_birsp_if.sv
rtl/if/ak_lbuf_wr_if.sv
rtl/if/ak_elog_if.sv
rtl/common/ak_ram_1r1w.sv
rtl/common/ak_fifo.sv
rtl/common/ak_rr_arb.sv
-f rtl/snoop/snoop.f
-f rtl/snoop/snoop_chk.f
dv/unit/snoop/tb_snoop.sv
