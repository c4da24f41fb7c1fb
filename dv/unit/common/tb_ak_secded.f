-f rtl/common.f
-f rtl/common_chk.f
dv/unit/common/tb_ak_secded_case.sv
dv/unit/common/tb_ak_secded.sv
