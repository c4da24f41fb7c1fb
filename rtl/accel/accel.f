rtl/accel/ak_accel_pkg.sv
rtl/accel/ak_accel_order.sv
rtl/accel/ak_accel_read_split.sv
rtl/accel/ak_accel_write_addr.sv
rtl/accel/ak_accel_write_data.sv
rtl/accel/ak_accel_intake.sv
rtl/accel/ak_accel_read_return.sv
rtl/accel/ak_accel_write_return.sv
rtl/accel/ak_accel_lane.sv
rtl/accel/ak_accel_input.sv
rtl/accel/ak_accel_port.sv
