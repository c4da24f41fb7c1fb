# ARGUMENTS
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> name value]} {
    error "synth.tcl: argument '$word' is not name=value"
  }
  set arg($name) $value
}
foreach name {top sdc out_dir cell_libs macro_libs dont_use files parameters threads effort} {
  if {![info exists arg($name)]} {
    error "synth.tcl: argument $name is missing"
  }
}

# LIBRARIES
# Standard cells come first, because the first library sets the time unit.
foreach lib $arg(cell_libs) {
  read_liberty $lib
}
foreach lib $arg(macro_libs) {
  read_liberty $lib
}
set_dont_use $arg(dont_use)

# DESIGN
set read_options [list -top $arg(top)]
foreach parameter $arg(parameters) {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options -ignore_assertions {*}$arg(files)

set_thread_count $arg(threads)
set_design_rules -same_polarity -no_loops
set_reset_inputs rst_n

read_sdc $arg(sdc)

# BUILD
synthesize -effort $arg(effort)

# REPORTS
set out $arg(out_dir)

# The reset fans out to every control register and is buffered only in
# placement, so its paths are reported on their own and kept out of the
# other reports. This exception acts on the reports only.
report_checks -from [get_ports rst_n] -digits 1 > $out/reset_path.txt
set_false_path -from [get_ports rst_n]

report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt
report_cell_usage -flat > $out/cells.txt
report_memories > $out/memories.txt
# Every failing endpoint, then in one report the worst path of each group of
# endpoints whose names differ only in their indices
report_checks -path_count 1000000 -slack_max 0 -format end -digits 1 > $out/failing.txt
set worst [dict create]
set failing [open $out/failing.txt]
while {[gets $failing line] >= 0} {
  if {[regexp {^Endpoint (\S+), slack } $line -> pin]} {
    regsub -all {\[\d+\]} $pin {} group
    if {![dict exists $worst $group]} {
      dict set worst $group $pin
    }
  }
}
close $failing
# An endpoint without a hierarchy separator is a top-level port
set pins {}
foreach name [dict values $worst] {
  if {[string first / $name] >= 0} {
    lappend pins {*}[get_pins $name]
  } else {
    lappend pins {*}[get_ports $name]
  }
}
if {[llength $pins] > 0} {
  report_checks -to $pins -path_count [llength $pins] -format full -digits 1 > $out/groups.txt
} else {
  set group_file [open $out/groups.txt w]
  puts $group_file "no failing endpoint"
  close $group_file
}

# Macro instances with their library cell, one per line
set macro_file [open $out/macros.txt w]
foreach cell [get_cells -filter "is_macro == true"] {
  puts $macro_file "[get_full_name $cell] [get_property $cell ref_name]"
}
close $macro_file

write_netlist $out/netlist.v
