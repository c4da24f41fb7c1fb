[tasks]
exclusive

[options]
mode bmc
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang rtl/pkg/ak_pkg.sv -f rtl/common.f -f rtl/if/if.f -f rtl/filter/filter.f ak_filter_excl_formal.sv --top ak_filter_excl_formal
prep -top ak_filter_excl_formal

[files]
rtl ../../rtl
ak_filter_excl_formal.sv
