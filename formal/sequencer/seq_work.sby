# Work conservation: no live slot is left idle while a tree root holds a
# token. Unbounded proof by k-induction at depth 2, on the harness of the
# order check.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DCHECK_WORK=1 gz_pkg.sv gz_config_if.sv gz_queue_if.sv gz_walk_if.sv gz_credit_if.sv gz_op_if.sv gz_seq_fifo.sv gz_seq_node.sv gz_seq_tree.sv gz_seq_credit.sv gz_seq_leaf.sv gz_issue.sv gz_sequencer.sv gz_ingress_reserved.sv seq_formal.sv --top seq_formal
prep -top seq_formal

[files]
../../rtl/gz_pkg.sv
../../rtl/gz_config_if.sv
../../rtl/gz_queue_if.sv
../../rtl/gz_walk_if.sv
../../rtl/gz_credit_if.sv
../../rtl/gz_op_if.sv
../../rtl/gz_seq_fifo.sv
../../rtl/gz_seq_node.sv
../../rtl/gz_seq_tree.sv
../../rtl/gz_seq_credit.sv
../../rtl/gz_seq_leaf.sv
../../rtl/gz_issue.sv
../../rtl/gz_sequencer.sv
../../rtl/gz_ingress_reserved.sv
seq_formal.sv
