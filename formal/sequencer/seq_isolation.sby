# Isolation bound of the specification, (L + 2) + (2L + 2) * N other grants
# between the release of a conforming token and its grant, with L = 2 and N
# the venues that are not conforming at some time during the wait. A free
# input picks, once, a credit token of an entry whose venue has conformed
# since the entry was accepted, and the harness counts the live slots from
# its release to its grant that go to anything other than an older token
# released while its venue conformed (a_isolation). The harness is the one of
# the order proof.
#
# Venues 0 and 1 may flood and spill into an overflow path of two entries.
# Venue 0 has the whole share of 224 and venue 1 a share of zero, as have
# venues 2 and 3, which do not spill but may run out of credit and release
# spare tokens. Every credit cap is 8 and reserved queues hold 8 entries, so a
# flooding venue can fill its leaf and node FIFOs (2L + 2 = 6 tokens).
#
# Bounded model check, 20 cycles from reset (steps 0 to 19). Initialization
# takes steps 1 and 2. The first beat, stamped 0, is written in step 3 and
# released in step 4, and its token passes the leaf FIFO and the node FIFO
# into the root FIFO in step 7, the first step in which anything can be
# granted. Breaking the bound B takes B + 1 other grants, at most one a
# cycle, before the watched grant, which is therefore in step B + 8 at the
# earliest. That is step 18 with one venue not conforming (B = 10) and step 24
# with two (B = 16). The check runs in the step of the grant, so this depth
# reaches the first case and not the second. make formal-seq-isolation-deep
# runs a copy of this script at depth 25, which reaches both, outside CI.
# Neither run shows that the bound is reached, and the bound is not proved
# for longer traces.
#
# Time rises by one every cycle and is counted in 6 bits, which lasts to step
# 32. Memories are mapped to registers before every register without a reset
# is set to zero, so unwritten queue slots start at zero as well. The
# invariants of the order proof are not asserted here. bmc3 runs with its
# CaDiCaL solver. On this RTL the check passed in 58 s of processor time
# (55 s of wall time) at a load average of about 8 on the machine's 8 cores,
# and the copy at depth 25 in 421 s of processor time (487 s of wall time)
# at a load average of about 18.

[options]
mode bmc
depth 20

[engines]
abc bmc3 -c

[script]
read_slang -DCHECK_ISOLATION=1 -DCHECK_INVARIANTS=0 -G RESERVED=8 -G FIXED_SETTINGS=1 -G TIME_BITS=6 -G FLOOD=4'b0011 -G ZERO_SHARE=4'b0010 -G FIRST_STAMP=0 gz_pkg.sv gz_config_if.sv gz_queue_if.sv gz_walk_if.sv gz_credit_if.sv gz_op_if.sv gz_seq_fifo.sv gz_seq_node.sv gz_seq_tree.sv gz_seq_credit.sv gz_seq_leaf.sv gz_issue.sv gz_sequencer.sv gz_ingress_reserved.sv seq_formal.sv --top seq_formal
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
