rtl/mem/ak_mem_id_lists_chk.sv
rtl/mem/ak_mem_channel_chk.sv
rtl/mem/ak_mem_write_side_chk.sv
rtl/mem/ak_mem_bind.sv
