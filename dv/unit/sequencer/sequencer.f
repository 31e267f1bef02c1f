rtl/gz_pkg.sv
rtl/gz_config_if.sv
rtl/gz_queue_if.sv
rtl/gz_walk_if.sv
rtl/gz_credit_if.sv
rtl/gz_op_if.sv
rtl/gz_seq_fifo.sv
rtl/gz_seq_node.sv
rtl/gz_seq_tree.sv
rtl/gz_seq_credit.sv
rtl/gz_seq_leaf.sv
rtl/gz_issue.sv
rtl/gz_sequencer.sv
dv/checkers/gz_seq_fifo_chk.sv
dv/checkers/gz_seq_node_chk.sv
dv/checkers/gz_seq_leaf_chk.sv
dv/checkers/gz_seq_credit_chk.sv
dv/checkers/gz_sequencer_chk.sv
dv/checkers/gz_work_chk.sv
dv/unit/sequencer/tb_gz_sequencer.sv
