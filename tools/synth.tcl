# Block synthesis script

# Read the words
array set option {-threads 1 -param {} -memory_limit 4096 -keep {} -same_polarity 0 -stages {}}
foreach {name value} $argv {
  if {$name eq "-param"} {
    lappend option(-param) $value
  } else {
    set option($name) $value
  }
}
foreach name {-top -list -sdc -out -libs -macro_libs} {
  if {![info exists option($name)]} {
    puts stderr "synth: missing $name"
    exit 2
  }
}
set out_dir $option(-out)
file mkdir $out_dir

# Read the cell libraries, then the macros
# The standard cells go first because the first library sets the units (ps).
foreach lib $option(-libs) {
  read_liberty $lib
}
foreach lib $option(-macro_libs) {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $option(-threads)
set_memory_limit $option(-memory_limit)
if {$option(-same_polarity)} {
  set_design_rules -same_polarity
}

# Keep the layout units as modules with the ports of the text
if {[llength $option(-keep)] > 0} {
  puts "synth: keeping [llength $option(-keep)] modules: $option(-keep)"
  set_keep_hierarchy -ports {*}$option(-keep)
}

# Collect the sources from the file list
set sources {}
set includes {}
set list_file [open $option(-list) r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim [regsub {//.*$|#.*$} $line ""]]
  if {$line eq ""} {
    continue
  } elseif {[string match "+incdir+*" $line]} {
    lappend includes [string range $line 8 end]
  } else {
    lappend sources $line
  }
}
close $list_file
puts "synth: $option(-top) from [llength $sources] files, parameters $option(-param)"

# Read the design
set read_words [list -top $option(-top)]
foreach dir $includes {
  lappend read_words -include $dir
}
foreach param $option(-param) {
  lappend read_words -parameter $param
}
read_rtl {*}$read_words {*}$sources
read_sdc $option(-sdc)

# Keep the register copies of the RTL apart
# Copies that split a wide fan-out load equal values, which synthesis would
# otherwise join back into one register. Smaller builds may have none. A kept
# module's cells are named with a slash after its instance, so each pattern
# is given in both spellings.
set copy_patterns {
  u_publisher.write_address_copy[*]*
  u_publisher.write_value_copy[*]*
  u_ingress.u_pool.link_index[*]*
  u_publisher/write_address_copy[*]*
  u_publisher/write_value_copy[*]*
  u_ingress.u_pool/link_index[*]*
}
foreach pattern $copy_patterns {
  set copies [get_cells -quiet $pattern]
  puts "synth: [llength $copies] register bits kept apart for $pattern"
  if {[llength $copies] > 0} {
    set_dont_touch $copies
  }
}

# Build
if {$option(-stages) ne ""} {
  synthesize -stages $option(-stages)
} else {
  synthesize
}
write_netlist $out_dir/netlist.v

# Write the reports
report_results > $out_dir/results.rpt
report_worst_slack -max > $out_dir/worst_slack.rpt
report_tns > $out_dir/tns.rpt
report_checks -path_count 5000 -format end > $out_dir/endpoints.rpt

# Write the worst path into each of the worst registers
# Bits of one register share their logic, so one full path per register
# shows more distinct paths than the worst endpoints alone.
set seen {}
set worst_pins {}
set endpoint_file [open $out_dir/endpoints.rpt r]
foreach line [split [read $endpoint_file] "\n"] {
  if {![regexp {^Endpoint (\S+), slack} $line -> pin]} {
    continue
  }
  regsub {(\[\d+\])?(\$_\w+)?/\w+$} $pin "" register
  if {[lsearch -exact $seen $register] < 0 && [llength $seen] < 20} {
    lappend seen $register
    lappend worst_pins $pin
  }
}
close $endpoint_file
report_checks -path_count 1 > $out_dir/timing.rpt
foreach pin [lrange $worst_pins 1 end] {
  report_checks -to $pin >> $out_dir/timing.rpt
}
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_check_types > $out_dir/design_rules.rpt
