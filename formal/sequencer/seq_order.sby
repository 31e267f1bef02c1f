# Time order among conforming entries, proved for every trace. A free input
# picks, once, a credit token as its venue releases it, when the venue has
# conformed since the entry was accepted. The harness follows this watched
# token through the FIFOs of the credit tree to its grant, and no token of
# another conforming entry with a later stamp, or with an equal stamp and a
# higher venue, may be granted while it waits (a_order). The harness also
# follows the watched token's entry until its venue pops it, whichever token
# does, and no conforming entry of another venue with a later stamp may be
# issued before it (a_entry_order). An entry whose token is not yet released
# cannot be passed either, because its conforming venue then holds an older
# token in the tree, which another choice of the input watches. The keying
# rule of every release is checked beside the order (a_key_rule).
#
# CI runs this script as a bounded check from reset, 20 cycles deep, with
# every invariant below asserted as well. make formal-seq-order-proof runs a
# copy of it by k-induction at depth 2, which proves the order for every
# trace, outside CI, because it needs about 19 minutes of one core and CI
# runs its proofs beside the tests.
#
# The induction step holds with the following invariants, each asserted in
# every step. The least key an unreleased entry can still get is its stamp,
# or the release time when its venue is backlogged or the entry came through
# the pool.
#
#   a_watch                the watched token sits where it is followed, and
#                          every token ahead of it on its path is no later
#   a_candidates           an unreleased entry accepted within its venue's
#                          conforming run is no earlier than the tokens on its
#                          path, and later than the tokens the venue released
#                          within the run
#   a_floors               every credit token below a position, and the least
#                          key of every unreleased entry in its subtree, is no
#                          earlier than the position's floor
#   a_heap                 the same keys are no earlier than the tokens held
#                          at the position
#   a_keys_past            credit keys lie before the release time
#   a_floor_past           floors lie no later than the fresh time
#   a_nodes                a merge node's registered compare of two held heads
#                          equals the compare of those heads, and its
#                          registered pick is a held head that no held head or
#                          arriving key on the other side precedes
#   a_fifos                a FIFO tail sits behind a head, no earlier in the
#                          credit tree, and a token lies in its own venue's
#                          subtree
#   a_counters             a leaf's count of its credit tokens matches its
#                          tokens, its count of grants left until its newest
#                          on-time token has gone is no larger, and no spare
#                          token of the venue is granted while that count is
#                          not zero
#   a_entries              while its venue's newest on-time credit token is
#                          at or behind it, a credit token stands for the
#                          entry as far from its venue's queue head as the
#                          token is from the front of its venue's credit
#                          tokens, with that entry's tag, and with its stamp
#                          when released on time. The tokens behind the newest
#                          on-time one are late, no late token is conforming,
#                          and every conforming entry, the watched one
#                          included, has such a token
#   a_tokens, a_spare      a released entry not yet popped has one token, and
#                          a leaf's spare count equals its spare tokens in the
#                          tree
#   a_time, a_pointers,    the delayed times and each venue's backlog, the
#   a_candidate_registers, queue pointers, release counts and room flags, the
#   a_stamps               candidate registers and the stamp order of the
#                          reserved queues
#
# The harness has 4 venues and reserved queues of 2 entries. Venues 0 and 2
# may spill into an overflow path of two entries and refill from it. Any
# shares and credit caps that a commit accepts are allowed, egress credit
# returns at random and a sweep runs whenever the environment likes. A venue
# conforms in a cycle when it is not backlogged as the keying rule defines
# it, no pool entry waits in its reserved queue, none of its late credit
# tokens is in the credit tree and it releases no spare token. Time rises by
# one every cycle and is counted in the full 64 bits. Memories are mapped to
# registers, and registers without a reset start at zero, which only the base
# case sees. On this RTL the induction proof passed in 1,161 s of processor
# time (1,233 s of wall time) while the machine's load average was 5 to 24
# on its 8 cores, and the bounded check with bmc3 and its CaDiCaL solver
# passed in 245 s of processor time (233 s of wall time) at a load average
# of about 6.

[options]
mode bmc
depth 20

[engines]
abc bmc3 -c

[script]
read_slang -DCHECK_ORDER=1 -G RESERVED=2 gz_pkg.sv gz_config_if.sv gz_queue_if.sv gz_walk_if.sv gz_credit_if.sv gz_op_if.sv gz_seq_fifo.sv gz_seq_node.sv gz_seq_tree.sv gz_seq_credit.sv gz_seq_leaf.sv gz_issue.sv gz_sequencer.sv gz_ingress_reserved.sv seq_formal.sv --top seq_formal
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
