rtl/common/ak_ram_pkg.sv
rtl/common/ak_secded_pkg.sv
rtl/common/ak_ram_sp.sv
rtl/common/ak_ram_1r1w.sv
rtl/common/ak_fifo.sv
rtl/common/ak_credit_tx.sv
rtl/common/ak_credit_rx.sv
rtl/common/ak_rr_arb.sv
rtl/common/ak_secded_enc.sv
rtl/common/ak_secded_dec.sv
