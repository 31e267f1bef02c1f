# Shared pool at 4 venues and 8 entries: every entry is in exactly one of the
# free list, one venue list and the pending register (a refill in flight is
# its list's head in its read cycle and pending in the next), each venue's
# entries land in spill order with none lost or repeated, no refill read
# meets a write to its word, a spill waits fewer than 4 cycles while an
# entry is free, and the refill grant, read index and forwarding equal those
# of one round-robin arbiter over every request, the pop's room included.
# Unbounded: k-induction at depth 1, with the step's invariants written as
# assertions in the harness (a map of every entry's place and rank and a
# shadow of each venue list in order).
# Spill and refill requests and pops are free, since the pool serves any
# pattern of them. Spilled entries carry only their venue and a per-venue
# count, because the pool never looks at entry data.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang gz_pkg.sv gz_ram_1r1w.sv gz_ingress_arbiter.sv gz_pool.sv gz_pool_formal.sv --top gz_pool_formal
prep -top gz_pool_formal
memory_map
opt -fast

[files]
../../rtl/gz_pkg.sv
../../rtl/gz_ram_1r1w.sv
../../rtl/gz_ingress_arbiter.sv
../../rtl/gz_pool.sv
gz_pool_formal.sv
