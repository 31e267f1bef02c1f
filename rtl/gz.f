rtl/gz_pkg.sv
rtl/gz_config_if.sv
rtl/gz_state_if.sv
rtl/gz_event_if.sv
rtl/gz_queue_if.sv
rtl/gz_walk_if.sv
rtl/gz_credit_if.sv
rtl/gz_op_if.sv
rtl/gz_row_if.sv
rtl/gz_result_if.sv
rtl/gz_ram_1r1w.sv
rtl/gz_csr_counters.sv
rtl/gz_csr.sv
rtl/gz_ingress.sv
rtl/gz_venue_state.sv
rtl/gz_sequencer.sv
rtl/gz_quote_table.sv
rtl/gz_consolidate_nbbo.sv
rtl/gz_consolidate_montage.sv
rtl/gz_publisher.sv
rtl/gz_nbbo_top.sv
