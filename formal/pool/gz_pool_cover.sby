# Reachability of the pool corner cases: one venue holding all 8 entries, a
# refill meeting a spill on a one-entry list, a spill handed the pending
# entry, a push and pop on a one-entry free list, a refill landed from the
# spill copy, and a full pool drained.
# Cover, 20 cycles from reset, same harness as gz_pool. The last goal is
# reached at step 17.
[options]
mode cover
depth 20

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
