# Work conservation as the specification states it: no live slot is left idle
# while an entry that was accepted 6 or more cycles earlier is stored and has
# not yet been granted. The 6 cycles are the release delay of 3, the leaf FIFO
# and the 2 tree levels. The harness writes every entry, so an entry's stamp
# is its acceptance time, and an entry on the overflow path counts as stored
# from its acceptance (a_work).
#
# The harness is the one of the order proof with reserved queues of 8 entries,
# and a venue with entries on its overflow path refills in every cycle in
# which its reserved queue has room. Smaller queues, or refills held back by
# the environment, would leave slots idle while an entry waits on the overflow
# path, because a refill takes 6 cycles from the pop that makes room to the
# grant of the refilled entry. Time rises by one every cycle and is counted in
# 6 bits, which lasts to step 32.
#
# Bounded model check, 17 cycles from reset (steps 0 to 16). The first entry
# is accepted in step 2 and can first be granted in step 8. Step s runs at
# time s - 1. The order proof's invariants are not asserted here. bmc3 runs
# with its CaDiCaL solver.
#
# The check reaches the case of review row R8-11 in step 15: venue 2 releases
# its last credit token with entries behind it and sends the next entry to the
# spare tree, while venue 0's lone on-time credit token climbs on the other
# side of the root. It passes on this RTL (see the README's proof table for
# its time). Deeper runs are not part of CI.

[options]
mode bmc
depth 17

[engines]
abc bmc3 -c

[script]
read_slang -DCHECK_WORK=1 -DCHECK_INVARIANTS=0 -G RESERVED=8 -G EAGER_REFILL=1 -G TIME_BITS=6 gz_pkg.sv gz_config_if.sv gz_queue_if.sv gz_walk_if.sv gz_credit_if.sv gz_op_if.sv gz_seq_fifo.sv gz_seq_node.sv gz_seq_tree.sv gz_seq_credit.sv gz_seq_leaf.sv gz_issue.sv gz_sequencer.sv gz_ingress_reserved.sv seq_formal.sv --top seq_formal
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
