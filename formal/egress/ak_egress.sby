[tasks]
egress

[options]
mode bmc
depth 12

[engines]
abc scorr; dc2; bmc3

[script]
read_slang rtl/pkg/ak_pkg.sv -f rtl/common.f -f rtl/if/if.f -f rtl/egress/egress.f ak_egress_formal.sv --top ak_egress_formal
prep -top ak_egress_formal
opt -full
opt_clean

[files]
rtl ../../rtl
ak_egress_formal.sv
