-f rtl/common.f
-f rtl/macros.f
-f rtl/common_chk.f
dv/unit/common/tb_ak_fifo_case.sv
dv/unit/common/tb_ak_fifo.sv
