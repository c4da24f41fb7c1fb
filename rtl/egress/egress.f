rtl/egress/ak_egress_ndr.sv
rtl/egress/ak_egress_drs.sv
rtl/egress/ak_egress_snoop.sv
rtl/egress/ak_host_egress.sv
