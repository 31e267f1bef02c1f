# Time order among conforming venues: entries of venues 1 and 3, which
# conform throughout, leave the sequencer in stamp order, equal stamps lower
# venue first. Venues 0 and 2 may flood, spill into an overflow path of two
# entries, refill from it and hold spare tokens. The keying rule of every
# release is checked beside the order (a_key_rule).
#
# Bounded model check, 18 cycles from reset. Reserved queues hold 4 entries,
# any shares and credit caps that a commit accepts are allowed, and time
# rises by one every cycle. Any strictly rising time gives the same compares,
# and 18 cycles of it fit the 7 bits counted here. Memories are mapped to
# registers before every register without a reset is set to zero, which only
# the data of empty FIFO and queue slots sees. bmc3 runs with its CaDiCaL
# solver, as in the isolation check.

[options]
mode bmc
depth 18

[engines]
abc bmc3 -c

[script]
read_slang -DCHECK_ORDER=1 -G TIME_BITS=7 gz_pkg.sv gz_config_if.sv gz_queue_if.sv gz_walk_if.sv gz_credit_if.sv gz_op_if.sv gz_seq_fifo.sv gz_seq_node.sv gz_seq_tree.sv gz_seq_credit.sv gz_seq_leaf.sv gz_issue.sv gz_sequencer.sv gz_ingress_reserved.sv seq_formal.sv --top seq_formal
prep -top seq_formal
memory_map
opt -fast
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
