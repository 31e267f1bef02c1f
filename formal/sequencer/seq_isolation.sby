# Isolation bound of the specification, (L + 2) + (2L + 2) * N other grants
# between a conforming release and its grant, with L = 2 and N the venues
# that have stopped conforming (16 with both flooding venues).
#
# Bounded model check, 14 cycles from reset. This does not reach the bound.
# Reserved queues hold 8 entries so that a flooding venue can fill its leaf
# and node FIFOs (2L + 2 = 6 tokens), the flooding venues 0 and 2 have share
# 112 and the conforming venues 1 and 3 share 0, and every credit cap is 8.
# The first entry is placed in cycle 4 (time 3, after one reset and two init
# cycles) and released in cycle 5. Seventeen other grants take seventeen more
# cycles, so no trace shorter than 23 cycles can break the bound, and one
# that puts 16 older flooding entries ahead of the conforming token needs
# about 8 more cycles of arrivals first: about 31 cycles in all. Time is
# counted in 7 bits and registers without a reset start at zero, as in the
# order check.

[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang -DCHECK_ISOLATION=1 -G RESERVED=8 -G FIXED_SETTINGS=1 -G TIME_BITS=7 gz_pkg.sv gz_config_if.sv gz_queue_if.sv gz_walk_if.sv gz_credit_if.sv gz_op_if.sv gz_seq_fifo.sv gz_seq_node.sv gz_seq_tree.sv gz_seq_credit.sv gz_seq_leaf.sv gz_issue.sv gz_sequencer.sv gz_ingress_reserved.sv seq_formal.sv --top seq_formal
prep -top seq_formal
setundef -zero -init
opt -fast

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
