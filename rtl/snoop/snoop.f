rtl/snoop/ak_snoop_pkg.sv
rtl/snoop/ak_snoop_free_list.sv
rtl/snoop/ak_snoop_host_tags.sv
rtl/snoop/ak_snoop_issue.sv
rtl/snoop/ak_snoop_timer.sv
rtl/snoop/ak_snoop_requests.sv
rtl/snoop/ak_snoop_resolve.sv
rtl/snoop/ak_snoop_engine.sv
