[tasks]
ahead

[options]
# Induction closes at depth 1. The base case runs to 12 steps so that it
# reaches the highest count the design can hold (8, in step 10), and a
# lower AHEAD_LIMIT fails with a trace rather than an undecided step.
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang rtl/pkg/ak_pkg.sv -f rtl/common.f -f rtl/if/if.f -f rtl/mem/mem.f ak_mem_ahead_formal.sv --top ak_mem_ahead_formal
prep -top ak_mem_ahead_formal
opt -full
opt_clean

[files]
rtl ../../rtl
ak_mem_ahead_formal.sv
