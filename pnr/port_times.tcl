# Port times of the layout units in the synthesized block

foreach name {PORT_TIMES_LEFS PORT_TIMES_LIBS PORT_TIMES_NETLIST PORT_TIMES_TOP PORT_TIMES_SDC PORT_TIMES_UNITS
  PORT_TIMES_GLUE PORT_TIMES_OUT PORT_TIMES_DRIVER PORT_TIMES_LOAD} {
  if {![info exists ::env($name)]} {
    puts "port_times: $name is not set"
    exit 1
  }
}

# Read the block with its units kept as modules
foreach lef $::env(PORT_TIMES_LEFS) {
  read_lef $lef
}
foreach lib $::env(PORT_TIMES_LIBS) {
  read_liberty $lib
}
read_verilog $::env(PORT_TIMES_NETLIST)
link_design -hier $::env(PORT_TIMES_TOP)
read_sdc $::env(PORT_TIMES_SDC)

# Size the drivers of wide nets as the layouts will buffer them
# Synthesis leaves nets that cross a unit's ports unbuffered, some with a
# hundred loads, and such a net would otherwise take nanoseconds to switch.
# Nothing is placed, so the repair only sizes drivers, which adds no ports to
# the units, and no wires are timed.
repair_design

# Read the places of every unit
set unit_places [dict create]
set units_file [open $::env(PORT_TIMES_UNITS) r]
foreach line [split [read $units_file] "\n"] {
  if {[llength $line] >= 4} {
    foreach place [lrange $line 3 end] {
      dict set unit_places $place [lindex $line 0]
    }
  }
}
close $units_file

# Take the later edge of an arrival and the earlier of a required time
proc worst {object kind pick} {
  set found {}
  foreach edge {rise fall} {
    set value [get_property $object ${kind}_max_$edge]
    if {![string is double -strict $value] || [string match -nocase "*inf*" $value]} {
      continue
    }
    if {$found eq "" || ($pick eq "max" && $value > $found) || ($pick eq "min" && $value < $found)} {
      set found $value
    }
  }
  if {$found eq ""} {
    return "-"
  }
  return [format %.1f $found]
}

# Take the earliest required time of the loads that a pin reaches on its net
# The timer gives a module pin the required time of one of the loads on its
# net, not the earliest, so the loads are read one by one.
proc earliest_required {pin} {
  set found [worst $pin required min]
  foreach object [get_fanout -from $pin -pin_levels 1] {
    if {[get_property $object is_port]} {
      if {[get_property $object direction] ne "output"} {
        continue
      }
    } elseif {[get_property $object is_hierarchical] || [get_property $object direction] ne "input"} {
      continue
    }
    set time [worst $object required min]
    if {$time ne "-" && ($found eq "-" || $time < $found)} {
      set found $time
    }
  }
  return $found
}

# Name the unit place that holds a leaf pin, or glue
proc owner_of {pin_name} {
  set path [file dirname $pin_name]
  while {$path ne "." && $path ne "/"} {
    if {[dict exists $::unit_places $path]} {
      return $path
    }
    set path [file dirname $path]
  }
  return glue
}

# Name the leaf pin or top port that drives a pin's net
proc driver_of {pin} {
  foreach object [get_fanin -to $pin -pin_levels 1] {
    if {[get_property $object is_port]} {
      if {[get_property $object direction] eq "input"} {
        return "port:[get_full_name $object]"
      }
    } elseif {![get_property $object is_hierarchical] && [get_property $object direction] eq "output"} {
      return [get_full_name $object]
    }
  }
  return "-"
}

# List what reads an output outside its own unit: glue, top ports with their required time, or other units
proc readers_of {pin place} {
  set readers {}
  foreach object [get_fanout -from $pin -pin_levels 1] {
    if {[get_property $object is_port]} {
      if {[get_property $object direction] eq "output"} {
        lappend readers "port:[get_full_name $object]@[worst $object required min]"
      }
    } elseif {![get_property $object is_hierarchical] && [get_property $object direction] eq "input"} {
      set owner [owner_of [get_full_name $object]]
      if {$owner ne $place} {
        lappend readers $owner
      }
    }
  }
  set readers [lsort -unique $readers]
  if {[llength $readers] == 0} {
    return "-"
  }
  return [join $readers ","]
}

# Write each unit pin's times and neighbours in the block
set out [open $::env(PORT_TIMES_OUT) w]
puts $out "# port times of $::env(PORT_TIMES_TOP), period [get_property [get_clocks clk] period]"
puts $out "# pin module place port direction arrival required driver readers"
puts $out "# launch module port arrival, capture module port required, through module from_signal port delay"
puts $out "# glue module port direction arrival required driver top_port@time,.."
set count 0
dict for {place module} $unit_places {
  set cell [get_cells [string map {[ \\[ ] \\]} $place]]
  if {[llength $cell] != 1} {
    puts "port_times: no single instance $place of $module"
    exit 1
  }
  foreach pin [get_pins -of_objects $cell] {
    if {[get_property $pin is_clock]} {
      continue
    }
    set direction [get_property $pin direction]
    set readers "-"
    if {$direction eq "output"} {
      set readers [readers_of $pin $place]
    }
    puts $out "pin $module $place [get_property $pin name] $direction [worst $pin arrival max]\
      [earliest_required $pin] [driver_of $pin] $readers"
    incr count
  }
}
puts "port_times: $count unit pins of the block"

# Name the leaf pin or top port that drives a pin's net, as an object
proc driver_object {pin} {
  foreach object [get_fanin -to $pin -pin_levels 1] {
    if {[get_property $object is_port]} {
      if {[get_property $object direction] eq "input"} {
        return $object
      }
    } elseif {![get_property $object is_hierarchical] && [get_property $object direction] eq "output"} {
      return $object
    }
  }
  return ""
}

# Find a glue port's net by a unit pin or a port of its parent, given as place and pin
# The top's own ports have the place -.
proc glue_net_pin {place pin_name} {
  if {$place eq "-"} {
    if {![dict exists $::top_ports $pin_name]} {
      return ""
    }
    return [dict get $::top_ports $pin_name]
  }
  if {![dict exists $::place_pins $place]} {
    set pins [dict create]
    set cell [get_cells -quiet [string map {[ \\[ ] \\]} $place]]
    if {[llength $cell] == 1} {
      foreach pin [get_pins -of_objects $cell] {
        dict set pins [get_property $pin name] $pin
      }
    }
    dict set ::place_pins $place $pins
  }
  set pins [dict get $::place_pins $place]
  if {![dict exists $pins $pin_name]} {
    return ""
  }
  return [dict get $pins $pin_name]
}

# Write the window of the net at each glue port, its driver and the top ports on it
# The net's arrival is its driver's, and its required time the earliest of
# its loads, the top output ports and the pin that names the net. Each top
# port is written with its arrival or required time.
set top_ports [dict create]
foreach port [concat [all_inputs] [all_outputs]] {
  dict set top_ports [get_full_name $port] $port
}
set place_pins [dict create]
set glue_count 0
set glue_file [open $::env(PORT_TIMES_GLUE) r]
set glue_lines [split [read $glue_file] "\n"]
close $glue_file
foreach line $glue_lines {
  if {[llength $line] == 0} {
    continue
  }
  if {[llength $line] != 5} {
    puts "port_times: cannot read the glue port '$line'"
    exit 1
  }
  lassign $line glue port direction place pin_name
  if {[regsub {\[\d+\]$} $port ""] in {clk rst_n}} {
    continue
  }
  set object [glue_net_pin $place $pin_name]
  if {$object eq ""} {
    puts "port_times: no pin $pin_name at $place for the glue port $glue $port"
    exit 1
  }
  set driver [driver_object $object]
  set arrival "-"
  set required "-"
  set driver_name "-"
  set ports {}
  if {$driver ne ""} {
    set arrival [worst $driver arrival max]
    if {[get_property $driver is_port]} {
      set driver_name "port:[get_full_name $driver]"
      lappend ports "[get_full_name $driver]@$arrival"
    } else {
      set driver_name [get_full_name $driver]
    }
    foreach load [get_fanout -from $driver -pin_levels 1] {
      if {[get_property $load is_port]} {
        if {[get_property $load direction] ne "output"} {
          continue
        }
        lappend ports "[get_full_name $load]@[worst $load required min]"
      } elseif {[get_property $load direction] ne "input"} {
        continue
      }
      set time [worst $load required min]
      if {$time ne "-" && ($required eq "-" || $time < $required)} {
        set required $time
      }
    }
  }
  set time [earliest_required $object]
  if {$time ne "-" && ($required eq "-" || $time < $required)} {
    set required $time
  }
  set ports [expr {[llength $ports] ? [join [lsort -unique $ports] ","] : "-"}]
  puts $out "glue $glue $port $direction $arrival $required $driver_name $ports"
  incr glue_count
}
puts "port_times: $glue_count glue port bits of the block"

# Read the glue netlists, which are timed alone like the units
set glue_modules [lsort -unique [lmap line $glue_lines {lindex $line 0}]]
set glue_modules [lsearch -all -inline -not -exact $glue_modules ""]
foreach glue $glue_modules {
  read_verilog [file join [file dirname $::env(PORT_TIMES_GLUE)] $glue netlist.v]
}

# Time each unit alone, driven, loaded and buffered at its ports as in its layout
# Every place of a unit is laid out from one netlist, so its delays from
# registers to outputs, from inputs to registers and from each input signal
# to each output hold for all places and join the block's paths at the ports.
# The glue is timed the same way, for the delays of the paths through it.
set modules [lsort -unique [dict values $unit_places]]
foreach module [concat $modules $glue_modules] {
  link_design $module
  read_sdc $::env(PORT_TIMES_SDC)
  unset_input_delay -clock port_clk [all_inputs -no_clocks]
  unset_output_delay -clock port_clk [all_outputs]
  set data_inputs {}
  foreach port [all_inputs -no_clocks] {
    if {[get_name $port] ne "rst_n"} {
      lappend data_inputs $port
    }
  }
  set data_outputs [all_outputs]
  set_driving_cell -lib_cell $::env(PORT_TIMES_DRIVER) -pin Y [all_inputs -no_clocks]
  set_load $::env(PORT_TIMES_LOAD) $data_outputs
  buffer_ports -inputs -outputs
  repair_design -pre_placement

  # Read the required time into registers at each input
  set_input_delay 0 -clock port_clk $data_inputs
  foreach port $data_inputs {
    puts $out "capture $module [get_name $port] [worst $port required min]"
  }
  unset_input_delay -clock port_clk $data_inputs

  # Read the arrival from registers at each output
  set_output_delay 0 -clock port_clk $data_outputs
  foreach port $data_outputs {
    puts $out "launch $module [get_name $port] [worst $port arrival max]"
  }

  # Read the delay from each input signal to each output
  set signals [dict create]
  foreach port $data_inputs {
    dict lappend signals [regsub {\[\d+\]$} [get_name $port] ""] $port
  }
  set paths_file $::env(PORT_TIMES_OUT).paths
  dict for {signal ports} $signals {
    set_input_delay 0 -clock port_clk $ports
    report_checks -from $ports -to $data_outputs -group_path_count [llength $data_outputs] \
      -endpoint_path_count 1 -format end -no_line_splits > $paths_file
    unset_input_delay -clock port_clk $ports
    set paths [open $paths_file r]
    foreach line [split [read $paths] "\n"] {
      if {[regexp {^(\S+) \(output\)\s+\S+\s+(-?[\d.]+)\s} $line -> port delay]} {
        puts $out "through $module $signal $port $delay"
      }
    }
    close $paths
  }
  file delete $paths_file
  puts "port_times: $module timed alone"
}
close $out
puts "port_times: $count unit pins, $glue_count glue port bits and [llength $modules] units written to $::env(PORT_TIMES_OUT)"
puts "port_times: [llength $glue_modules] glue modules timed alone"
