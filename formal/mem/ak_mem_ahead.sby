[tasks]
ahead

[options]
mode prove

[engines]
abc pdr

[script]
read_slang rtl/pkg/ak_pkg.sv -f rtl/common.f -f rtl/if/if.f -f rtl/mem/mem.f ak_mem_ahead_formal.sv --top ak_mem_ahead_formal
prep -top ak_mem_ahead_formal
opt -full
opt_clean

[files]
rtl ../../rtl
ak_mem_ahead_formal.sv
