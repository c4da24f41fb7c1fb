rtl/common/ak_ram_sp_chk.sv
rtl/common/ak_ram_1r1w_chk.sv
rtl/common/ak_fifo_chk.sv
rtl/common/ak_credit_tx_chk.sv
rtl/common/ak_credit_rx_chk.sv
rtl/common/ak_rr_arb_chk.sv
rtl/common/ak_secded_enc_chk.sv
rtl/common/ak_secded_dec_chk.sv
rtl/common/ak_common_bind.sv
