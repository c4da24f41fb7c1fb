rtl/pkg/ak_pkg.sv
rtl/common/ak_ram_pkg.sv
rtl/if/ak_amo_if.sv
rtl/if/ak_amo_rsp_if.sv
rtl/if/ak_lbuf_rd_if.sv
rtl/if/ak_lbuf_wr_if.sv
rtl/if/ak_opbuf_rd_if.sv
rtl/common/ak_ram_1r1w.sv
rtl/common/ak_fifo.sv
rtl/amo/ak_amo_extract.sv
rtl/amo/ak_amo_alu.sv
rtl/amo/ak_amo_merge.sv
rtl/amo/ak_amo_unit.sv
rtl/amo/ak_amo_unit_chk.sv
rtl/amo/ak_amo_bind.sv
dv/unit/amo/tb_amo.sv
