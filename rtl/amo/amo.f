rtl/amo/ak_amo_extract.sv
rtl/amo/ak_amo_alu.sv
rtl/amo/ak_amo_merge.sv
rtl/amo/ak_amo_unit.sv
