# Block constraints, 425 MHz, times in picoseconds

set clock_period 2353
set input_max 700
set input_min 50
set output_max 700
set output_min 50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Data ports only, because the reset is not buffered before placement
set data_inputs [get_ports {time_ns* venue_tvalid* venue_tdata* egress_tready
  s_axil_awaddr* s_axil_awvalid s_axil_wdata* s_axil_wstrb* s_axil_wvalid s_axil_bready
  s_axil_araddr* s_axil_arvalid s_axil_rready}]
set data_outputs [get_ports {venue_tready* egress_tvalid egress_tdata* s_axil_awready
  s_axil_wready s_axil_bresp* s_axil_bvalid s_axil_arready s_axil_rdata* s_axil_rresp*
  s_axil_rvalid}]

set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk $data_outputs
set_output_delay -min $output_min -clock clk $data_outputs
