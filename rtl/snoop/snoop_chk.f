rtl/snoop/ak_snoop_engine_chk.sv
rtl/snoop/ak_snoop_resolve_chk.sv
rtl/snoop/ak_snoop_requests_chk.sv
rtl/snoop/ak_snoop_host_tags_chk.sv
rtl/snoop/ak_snoop_bind.sv
