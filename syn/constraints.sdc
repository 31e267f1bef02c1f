# Block and unit constraints, 425 MHz, times in picoseconds

set clock_period 2353
set input_max 700
set input_min 50
set output_max 700
set output_min 50
set clock_uncertainty 50

create_clock -name clk -period $clock_period [get_ports clk]

# Time the ports against a virtual clock of the same period
# The neighbouring blocks' registers sit on the same clock tree, so the layout
# gives this clock the tree's arrival at the registers as its latency. Without
# it every input would miss hold by the insertion delay of the tree.
create_clock -name port_clk -period $clock_period
set_clock_uncertainty $clock_uncertainty [get_clocks {clk port_clk}]

# Collect the data ports
# Every input but the clock and the reset carries data, at the top and at the
# ports of each laid-out unit, so the lists are built rather than named.
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}
set data_outputs [all_outputs]

# Read the port shares of the consolidator's units in the layout flow
set unit_port_times {}
set glue_block_ports {}
if {[info exists ::env(RESULTS_DIR)] && [info exists ::env(PNR_SETTINGS_DIR)]} {
  source [file join $::env(PNR_SETTINGS_DIR) .. syn port_budgets.sdc]
}
set consolidator_unit [expr {[info exists ::env(DESIGN_NAME)] && [dict exists $unit_port_times $::env(DESIGN_NAME)]}]

# Time a laid-out unit's ports against one of its own registers
# The router gives the virtual clock one latency for both corners, from the
# fast corner's earliest arrival at the registers to the slow corner's latest
# (113 to 210 ps in a sequencer tree, 199 to 450 ps in the quote table, 187
# to 436 ps in the feed handler's window). An input is then launched at the
# slow corner's latest arrival and an output captured at the fast corner's
# earliest, so a unit with a deep tree loses that spread on every path
# through a port, and a path from an input to an output of one unit needs a
# hold delay of the whole spread. A reference pin gives each corner the
# unit's own arrival, as the registers of a neighbour on a balanced tree
# would see it. This holds for the units of both blocks; only the whole
# block in synthesis, which has no clock tree, uses the virtual clock.
set feed_unit [expr {[info exists ::env(RESULTS_DIR)] && [info exists ::env(DESIGN_NAME)]
  && [string match gz_feed_* $::env(DESIGN_NAME)]}]
set port_clock [list -clock port_clk]
if {$consolidator_unit || $feed_unit} {
  set port_registers [all_registers -clock_pins]
  if {[llength $port_registers] > 0} {
    set port_clock [list -clock clk -reference_pin [lindex $port_registers 0]]
  }
}

set_input_delay -max $input_max {*}$port_clock $data_inputs
set_input_delay -min $input_min {*}$port_clock $data_inputs
set_output_delay -max $output_max {*}$port_clock $data_outputs
set_output_delay -min $output_min {*}$port_clock $data_outputs

# Share the period at the ports of the feed handler's ordering units
# A stream head is compared, taken, written into the window and can settle a
# loss decision in the cycle that it reaches the arbiter, so one path crosses
# up to three ports of the splitter, arbiter, window and recovery units. The
# arbiter also counts the take and the duplicates in the control unit in that
# cycle, and the configuration from the control unit starts some of these
# paths. For each signal of the stream, window and loss interfaces, for those
# two counts and for the configuration, the lists give the time by which the
# driving unit must have it at its port: the arrival at that port on the
# worst path through it in the synthesized whole block, plus half that path's
# slack. A signal that reaches several units (the configuration, or a stream
# signal of the three inputs) takes the latest arrival and the least slack.
# The receiving unit takes this time as its input delay and the driving unit
# the rest of the period as its output delay, so the two add up to the period
# less the uncertainty. The minimum delays stay as above.
set stream_shares {
  ended 690 expected 1200 head 280 ready 1930 started 660 valid 820
}
set window_shares {
  end_sequence 430 end_valid 490 ended 1170 expected 280 expected_forced 530
  expected_limit 280 expected_plus 280 expected_plus_limit 280
  expected_slots 560 head_arrived 920 head_at_expected 1700 head_bound 1030
  head_distance 220 head_waiting 680 highest 300 hold 920 present_clear 1090
  present_landing 610 start_sequence 1860 start_valid 1210 started 710
  take_at_expected 1630 take_at_plus 1970 take_entry 2020 take_sequence 2020
  take_slots 2020 take_valid 1600
}
set loss_shares {
  advance 830 advance_source 1480 ended 620 expected 330 gap_end 1160
  held_sequence 570 held_valid 640 highest 1230 loss_forced 1170
  loss_limit 270 loss_ready 1930 loss_valid 1070 stall 590
}
set status_shares {
  duplicate 1970 taken 1960
}
set config_bus_shares {
  settings 540
}

# Give the stream head's message bytes and receive time a time of their own
# A splitter reads them through its queue pointer, while the kind, number and
# length of the head come from registers, and the arbiter only passes the bytes
# on to the window, so the low 576 bits of the head are due later.
set head_data_bits 576
set head_data_share 1280

# The splitter names its stream port stream, the arbiter its three inputs
set port_shares {}
foreach port_name {stream line_a line_b recovery} {
  foreach {signal share} $stream_shares {
    lappend port_shares $port_name.$signal $share
  }
}
foreach {signal share} $window_shares {
  lappend port_shares window.$signal $share
}
foreach {signal share} $loss_shares {
  lappend port_shares loss.$signal $share
}
foreach {signal share} $status_shares {
  lappend port_shares status.$signal $share
}
foreach {signal share} $config_bus_shares {
  lappend port_shares config_bus.$signal $share
}

foreach {signal share} $port_shares {
  set ports [get_ports -quiet $signal]
  if {[llength $ports] == 0} {
    continue
  }
  if {[get_property [lindex $ports 0] direction] eq "input"} {
    set_input_delay -max $share {*}$port_clock $ports
  } else {
    set_output_delay -max [expr {$clock_period - $clock_uncertainty - $share}] {*}$port_clock $ports
  }
}

foreach port_name {stream line_a line_b recovery} {
  for {set bit 0} {$bit < $head_data_bits} {incr bit} {
    set ports [get_ports -quiet "$port_name.head\[$bit\]"]
    if {[llength $ports] == 0} {
      continue
    }
    if {[get_property $ports direction] eq "input"} {
      set_input_delay -max $head_data_share {*}$port_clock $ports
    } else {
      set_output_delay -max [expr {$clock_period - $clock_uncertainty - $head_data_share}] {*}$port_clock $ports
    }
  }
}

# Leave the window's monitor outputs untimed
# Only the bound checkers read E after the cycle and its limit, so no logic
# of any unit lies behind these two ports.
foreach signal {window.expected_next window.expected_next_limit} {
  set ports [get_ports -quiet $signal]
  if {[llength $ports] > 0 && [get_property [lindex $ports 0] direction] eq "output"} {
    set_false_path -to $ports
  }
}

# Share the period at the ports of the consolidator's units
# A path between two units is timed in neither layout alone, so each signal
# that crosses a unit port gets one time in syn/port_budgets.sdc, generated
# from the port times of the synthesized builds: the middle between the
# latest arrival at the port and the earliest required time through it, which
# is the arrival plus half the slack of the worst path through the port. The
# driving unit takes the rest of the period as its output delay and every
# reading unit the time as its input delay, so the two add up to the period
# less the uncertainty. Ports that the same wire joins share one time, ports
# next to glue keep their own middle, and a port wired straight to a top port
# takes that port's delay. A port with no timed path in the block keeps the
# delays above. A regenerated time never eases a unit side against the
# committed file, so the two sides of a connection whose time moved add up
# to more than the period less the uncertainty.
# The glue of the top and of the parents is laid out as units too. A glue
# port takes the time of the unit side of its net, so the glue gets the rest
# of the period, and a path through glue has the allowance of a path through
# a unit, taken from the units beside it. A glue port on a top input, or on
# a top output that nothing else reads, keeps the block's delays.
# For hold, the driving unit's minimum output delay and the reading unit's
# minimum input delay together must not exceed the uncertainty, which stands
# for the skew between two units, so each side takes half of it.
# The ports are driven by a BUFx2 and loaded with the 0.51 fF of its input
# at the slow corner, as a port buffer of the neighbouring unit would be.
set unit_driving_cell BUFx2_ASAP7_75t_R
set unit_port_load 0.51
set unit_port_min [expr {$clock_uncertainty / 2.0}]

if {$consolidator_unit} {
  set_driving_cell -lib_cell $unit_driving_cell -pin Y [all_inputs -no_clocks]
  set_load $unit_port_load $data_outputs
  set_input_delay -min $unit_port_min {*}$port_clock $data_inputs
  set_output_delay -min $unit_port_min {*}$port_clock $data_outputs

  # Set whole signals first, then the bits that have a time of their own
  set unit_times [dict get $unit_port_times $::env(DESIGN_NAME)]
  foreach pass {signal bit} {
    foreach {signal time} $unit_times {
      if {[string match {*\[*} $signal] != ($pass eq "bit")} {
        continue
      }
      set ports [get_ports -quiet [string map {[ \\[ ] \\]} $signal]]
      if {[llength $ports] == 0} {
        continue
      }
      if {[get_property [lindex $ports 0] direction] eq "input"} {
        set_input_delay -max $time {*}$port_clock $ports
      } else {
        set_output_delay -max [expr {$clock_period - $clock_uncertainty - $time}] {*}$port_clock $ports
      }
    }
  }
}

# Keep the block's minimum delays at glue ports that meet only top ports
# The glue of the top is laid out as a unit of its own, and its ports on top
# ports that no other unit or glue reads see the block's neighbours.
if {$consolidator_unit && [dict exists $glue_block_ports $::env(DESIGN_NAME)]} {
  foreach signal [dict get $glue_block_ports $::env(DESIGN_NAME)] {
    set ports [get_ports -quiet [string map {[ \\[ ] \\]} $signal]]
    if {[llength $ports] == 0} {
      continue
    }
    if {[get_property [lindex $ports 0] direction] eq "input"} {
      set_input_delay -min $input_min {*}$port_clock $ports
    } else {
      set_output_delay -min $output_min {*}$port_clock $ports
    }
  }
}

# Time the reset in the layout flow only
# The layout flow sets RESULTS_DIR and reads this file once, before floorplan,
# then carries the constraints on to every later step. Until global placement
# the reset net has no wires and the port drives it ideally, and the repair
# after placement buffers it, so its delays hold from placement on. Synthesis
# would see every register on one unbuffered net, so it gets none.
if {[info exists ::env(RESULTS_DIR)]} {
  set_input_delay -max $input_max {*}$port_clock [get_ports rst_n]
  set_input_delay -min $input_min {*}$port_clock [get_ports rst_n]
}
