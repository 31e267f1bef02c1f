# Isolation bound of the specification, (L + 2) + (2L + 2) * N other grants
# between a conforming release and its grant, with L = 2 and N the venues
# that have stopped conforming. Only venue 0 floods, so N is at most 1 and
# the bound checked is 10. Venue 0 has the whole share of 224 and may spill
# into an overflow path of two entries. Venues 1 to 3 have share 0 and pay
# for every token. Reserved queues hold 8 entries, so venue 0 can fill its
# leaf and node FIFOs (2L + 2 = 6 tokens), and every credit cap is 8. The
# environment picks the release whose wait is counted.
#
# Bounded model check, 20 cycles from reset (steps 0 to 19). A beat accepted
# in step 1 at time 0 is written in step 3 and released in step 4, and its
# token passes the leaf FIFO and both node FIFOs, so no grant comes before
# step 7. Breaking the bound takes 11 other grants, at most one a cycle,
# before the conforming grant, which is therefore in step 18 at the earliest.
# The check runs in the cycle of that grant, so the depth passes that step
# by one. It still does not reach the bound in practice. The longest wait
# within 20 cycles is 6 other grants, reached in step 19 (with the bound
# lowered to 5 the harness fails there, and with 6 it passes), so the longer
# lead-up that a wait of 11 needs is not covered. The N = 2 case (bound 16)
# cannot break before step 24 and is left to the simulation checker.
#
# Time rises by one every cycle and is counted in 6 bits, which lasts to step
# 32. Memories are mapped to registers before every register without a reset
# is set to zero, so unwritten queue slots start at zero as well. bmc3 runs
# with its CaDiCaL solver, which needs less than half the time of the default
# one on this harness.

[options]
mode bmc
depth 20

[engines]
abc bmc3 -c

[script]
read_slang -DCHECK_ISOLATION=1 -G RESERVED=8 -G FIXED_SETTINGS=1 -G TIME_BITS=6 -G FLOOD=4'b0001 -G FIRST_STAMP=0 gz_pkg.sv gz_config_if.sv gz_queue_if.sv gz_walk_if.sv gz_credit_if.sv gz_op_if.sv gz_seq_fifo.sv gz_seq_node.sv gz_seq_tree.sv gz_seq_credit.sv gz_seq_leaf.sv gz_issue.sv gz_sequencer.sv gz_ingress_reserved.sv seq_formal.sv --top seq_formal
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
