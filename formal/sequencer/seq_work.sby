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
# Bounded model check, 17 cycles from reset (steps 0 to 16), which keeps the
# run within 15 minutes. The first entry is accepted in step 2 and can first
# be granted in step 8. The order proof's invariants are not asserted here.
# bmc3 runs with its CaDiCaL solver.
#
# On this RTL the check fails in step 12, after 69 s on a lightly loaded
# machine. In that live slot both roots are empty while venue 1 stores an
# entry accepted 6 cycles earlier. Venues 2 and 3 accept entries stamped 1,
# and venue 3 two more stamped 2 and 3. Venue 3's token loses the tie to
# venue 2's and its leaf FIFO fills, so it holds its entry stamped 3 for a
# cycle. When the leaf releases that entry in step 8, it floors at 3, open,
# because a leaf that has held a candidate cannot tell whether another
# releasable entry follows, and none does. In step 11 venue 1's token keyed 5
# stands alone at the left child of the root while venue 2's token keyed 6
# climbs on the right. The root node decided in step 10 on that right floor
# of 3, which a left key of 5 does not pass, so the token reaches the root in
# step 13. An exact floor needs the reserved queue to report a second
# releasable entry.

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
