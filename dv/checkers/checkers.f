dv/checkers/gz_montage_ref_pkg.sv
dv/checkers/gz_port_chk.sv
dv/checkers/gz_csr_counter_chk.sv
dv/checkers/gz_csr_chk.sv
dv/checkers/gz_venue_state_chk.sv
dv/checkers/gz_ingress_chk.sv
dv/checkers/gz_seq_fifo_chk.sv
dv/checkers/gz_seq_node_chk.sv
dv/checkers/gz_seq_leaf_chk.sv
dv/checkers/gz_seq_credit_chk.sv
dv/checkers/gz_sequencer_chk.sv
dv/checkers/gz_work_chk.sv
dv/checkers/gz_work_top_chk.sv
dv/checkers/gz_quote_table_chk.sv
dv/checkers/gz_consolidate_nbbo_chk.sv
dv/checkers/gz_consolidate_montage_chk.sv
dv/checkers/gz_publisher_chk.sv
dv/checkers/gz_egress_fifo_chk.sv
dv/checkers/gz_cover_chk.sv
