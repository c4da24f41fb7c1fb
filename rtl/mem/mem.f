rtl/mem/ak_mem_id_lists.sv
rtl/mem/ak_mem_write_side.sv
rtl/mem/ak_mem_channel.sv
