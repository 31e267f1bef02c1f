# Pin groups of the top's glue

# Read the buses and the generate index of each scalar port
set bus_bits [dict create]
set scalar_index [dict create]
foreach pin [[ord::get_db_block] getBTerms] {
  set name [$pin getName]
  if {[regexp {^(.+)\[(\d+)\]$} $name -> bus index]} {
    dict lappend bus_bits $bus $index
  } elseif {[regexp {_(\d+)_} $name -> index]} {
    dict lappend scalar_index $index $name
  }
}

# Keep the pins of one bit index side by side
# A bit of a queue entry is selected from the pool, a lane and 16 queues, and
# a bit of the popped head from 16 queues, so the cells of one bit join that
# bit's pins on some 50 buses. The narrow buses carry a bit per venue, and
# their bit 6 joins the scalar ports cut from the units of venue 6
# (g_venue[6]), because a queue's release reaches the sequencer's backlog
# flag through one gate.
set pin_groups [dict create]
dict for {bus indices} $bus_bits {
  set width [llength $indices]
  foreach index $indices {
    if {$width >= $::env(PNR_PIN_GROUP_WIDTH)} {
      dict lappend pin_groups "$width $index" "$bus\[$index\]"
    } else {
      dict lappend pin_groups "narrow $index" "$bus\[$index\]"
    }
  }
}
dict for {index names} $scalar_index {
  if {[dict exists $pin_groups "narrow $index"]} {
    dict set pin_groups "narrow $index" [concat [dict get $pin_groups "narrow $index"] $names]
  }
}
set grouped 0
dict for {key names} $pin_groups {
  if {[llength $names] > 1} {
    set_io_pin_constraint -group -pin_names $names
    incr grouped
  }
}
puts "pin_groups: $grouped groups of pins"
