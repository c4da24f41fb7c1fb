rtl/buffer/ak_line_buffer.sv
rtl/buffer/ak_operand_buffer.sv
