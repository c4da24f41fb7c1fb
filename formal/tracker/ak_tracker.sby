[tasks]
# make formal runs the tasks tagged default. paths is left out of it, see
# doc/formal.rst.
response bounded check_response default
order bounded check_order default
entries bounded check_entries default
drain drained default
cover default
paths cover_paths

[options]
bounded: mode bmc
bounded: depth 11
drained: mode bmc
drained: depth 44
cover: mode cover
cover: depth 36
cover_paths: mode cover
cover_paths: depth 16

[engines]
bounded: abc scorr; dc2; bmc3
drained: abc scorr; dc2; bmc3
cover: smtbmc yices
cover_paths: smtbmc yices

[script]
check_response: read_slang -D AK_CHECK_RESPONSE rtl/pkg/ak_pkg.sv -f rtl/common.f -f rtl/if/if.f -f rtl/tracker/tracker.f ak_tracker_shadow.sv ak_tracker_formal.sv --top ak_tracker_formal
check_order: read_slang -D AK_CHECK_ORDER rtl/pkg/ak_pkg.sv -f rtl/common.f -f rtl/if/if.f -f rtl/tracker/tracker.f ak_tracker_shadow.sv ak_tracker_formal.sv --top ak_tracker_formal
check_entries: read_slang -D AK_CHECK_ENTRIES rtl/pkg/ak_pkg.sv -f rtl/common.f -f rtl/if/if.f -f rtl/tracker/tracker.f ak_tracker_shadow.sv ak_tracker_formal.sv --top ak_tracker_formal
drained: read_slang -D AK_FAIR_AFTER_START -D AK_CHECK_DRAIN rtl/pkg/ak_pkg.sv -f rtl/common.f -f rtl/if/if.f -f rtl/tracker/tracker.f ak_tracker_shadow.sv ak_tracker_formal.sv --top ak_tracker_formal
cover: read_slang -D AK_CHECK_COVER rtl/pkg/ak_pkg.sv -f rtl/common.f -f rtl/if/if.f -f rtl/tracker/tracker.f ak_tracker_shadow.sv ak_tracker_formal.sv --top ak_tracker_formal -G DRAIN_BOUND=24
paths: read_slang -D AK_CHECK_COVER_PATHS rtl/pkg/ak_pkg.sv -f rtl/common.f -f rtl/if/if.f -f rtl/tracker/tracker.f ak_tracker_shadow.sv ak_tracker_formal.sv --top ak_tracker_formal
prep -top ak_tracker_formal
setundef -zero -init
opt -full
opt_dff -sat
opt_clean

[files]
rtl ../../rtl
ak_tracker_shadow.sv
ak_tracker_formal.sv
