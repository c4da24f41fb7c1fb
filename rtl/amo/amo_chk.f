rtl/amo/ak_amo_unit_chk.sv
rtl/amo/ak_amo_bind.sv
