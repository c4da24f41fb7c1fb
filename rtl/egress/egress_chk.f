rtl/egress/ak_host_egress_chk.sv
rtl/egress/ak_egress_drs_chk.sv
rtl/egress/ak_egress_snoop_chk.sv
rtl/egress/ak_egress_bind.sv
