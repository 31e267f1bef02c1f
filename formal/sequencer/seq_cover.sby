# Reachability, within 14 cycles from reset, of the cases the order proof
# watches: a conforming token of another venue granted while the watched one
# waits, a later conforming token still in the tree when the watched one is
# granted, a spare grant while it waits, and the release of an entry refilled
# from the overflow path after that path has emptied. It also reaches the
# spare root refused while its venue has a credit token released on time in
# the credit tree, and, for the work conservation check, a live slot granting
# an entry exactly 6 cycles after its acceptance and one granting an entry
# accepted earlier than that. The harness is the one of the order proof with
# reserved queues of 4 entries instead of 2. Time is counted in 7 bits, which
# lasts to step 64. On this RTL every case was reached in 74 s of processor
# time (69 s of wall time) while the machine's load average was about 15 on
# its 8 cores.

[options]
mode cover
depth 14
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang -DCHECK_COVER=1 -G TIME_BITS=7 gz_pkg.sv gz_config_if.sv gz_queue_if.sv gz_walk_if.sv gz_credit_if.sv gz_op_if.sv gz_seq_fifo.sv gz_seq_node.sv gz_seq_tree.sv gz_seq_credit.sv gz_seq_leaf.sv gz_issue.sv gz_sequencer.sv gz_ingress_reserved.sv seq_formal.sv --top seq_formal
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
