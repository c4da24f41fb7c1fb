dv/cover/ak_dcoh_cover.sv
dv/cover/ak_amo_cover.sv
dv/cover/ak_elog_cover.sv
dv/cover/ak_cover_bind.sv
