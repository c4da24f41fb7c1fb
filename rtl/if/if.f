rtl/if/ak_alloc_if.sv
rtl/if/ak_rsp_if.sv
rtl/if/ak_amo_rsp_if.sv
rtl/if/ak_tag_free_if.sv
rtl/if/ak_lbuf_wr_if.sv
rtl/if/ak_lbuf_rd_if.sv
rtl/if/ak_opbuf_wr_if.sv
rtl/if/ak_opbuf_rd_if.sv
rtl/if/ak_mem_cmd_if.sv
rtl/if/ak_mem_cpl_if.sv
rtl/if/ak_amo_if.sv
rtl/if/ak_elog_if.sv
rtl/if/ak_filter_if.sv
rtl/if/ak_snoop_if.sv
rtl/if/ak_setinv_if.sv
rtl/if/ak_bisnp_if.sv
rtl/if/ak_birsp_if.sv
rtl/if/ak_bias_if.sv
rtl/if/ak_bias_flip_if.sv
rtl/if/ak_bias_mem_if.sv
