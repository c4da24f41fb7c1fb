rtl/buffer/ak_line_buffer_chk.sv
rtl/buffer/ak_operand_buffer_chk.sv
rtl/buffer/ak_buffer_bind.sv
