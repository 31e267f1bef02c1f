# Block and unit constraints, 425 MHz, times in picoseconds

set clock_period 2353
set input_max 700
set input_min 50
set output_max 700
set output_min 50

create_clock -name clk -period $clock_period [get_ports clk]

# Time the ports against a virtual clock of the same period
# The neighbouring blocks' registers sit on the same clock tree, so the layout
# gives this clock the tree's arrival at the registers as its latency. Without
# it every input would miss hold by the insertion delay of the tree.
create_clock -name port_clk -period $clock_period
set_clock_uncertainty 50 [get_clocks {clk port_clk}]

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

set_input_delay -max $input_max -clock port_clk $data_inputs
set_input_delay -min $input_min -clock port_clk $data_inputs
set_output_delay -max $output_max -clock port_clk $data_outputs
set_output_delay -min $output_min -clock port_clk $data_outputs

# Time the reset in the layout flow only
# The layout flow sets RESULTS_DIR and reads this file once, before floorplan,
# then carries the constraints on to every later step. Until global placement
# the reset net has no wires and the port drives it ideally, and the repair
# after placement buffers it, so its delays hold from placement on. Synthesis
# would see every register on one unbuffered net, so it gets none.
if {[info exists ::env(RESULTS_DIR)]} {
  set_input_delay -max $input_max -clock port_clk [get_ports rst_n]
  set_input_delay -min $input_min -clock port_clk [get_ports rst_n]
}
