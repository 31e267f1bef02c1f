gebze-nbbo interface specification
===================================

gebze-nbbo takes one normalized quote record per beat on each of 16 venue
ports, orders the records through a fair sequencer, applies one record per
cycle to a quote table of NUM_SYMBOLS symbols by 16 venue columns,
consolidates the symbol's row and publishes the result on one egress port when
it changed. Two builds are shipped. The nbbo build publishes the best bid and
best ask in a 256-bit beat. The montage build publishes the top five
aggregated price levels of each side in a 1,024-bit beat. Everything you see
at the ports is described here, and a reference model can be written from this
document alone.

The block has one clock and one synchronous, active-low reset. Every port,
including the time input and the control port, is on that clock.

Parameters
----------

============== ============ ===================================================
Name           Value        Meaning
============== ============ ===================================================
BUILD          BUILD_NBBO   ``BUILD_NBBO`` (0) or ``BUILD_MONTAGE`` (1)
NUM_SYMBOLS    8,192        symbols (table rows); the layout run uses 256
NUM_VENUES     16           venue ports and table columns (fixed)
RESERVED_DEPTH 16           reserved queue entries per venue (fixed)
POOL_DEPTH     512          shared pool entries (fixed)
EGRESS_DEPTH   64           egress FIFO beats (fixed)
============== ============ ===================================================

Ports
-----

======================= ====== ============== ===============================================
Port                    Dir    Width          Description
======================= ====== ============== ===============================================
clk                     in     1              clock, 425 MHz target
rst_n                   in     1              synchronous reset, active low
time_ns                 in     64             time in nanoseconds, must never decrease
venue_tvalid            in     16             AXI4-Stream TVALID, one bit per venue
venue_tready            out    16             AXI4-Stream TREADY, one bit per venue
venue_tdata             in     16 x 256       AXI4-Stream TDATA, venue v at bits [256v+255:256v]
egress_tvalid           out    1              AXI4-Stream TVALID
egress_tready           in     1              AXI4-Stream TREADY
egress_tdata            out    256 or 1,024   AXI4-Stream TDATA, nbbo or montage beat
s_axil_awaddr           in     12             AXI4-Lite write address (bytes)
s_axil_awvalid          in     1
s_axil_awready          out    1
s_axil_wdata            in     32
s_axil_wstrb            in     4
s_axil_wvalid           in     1
s_axil_wready           out    1
s_axil_bresp            out    2              OKAY (0) or SLVERR (2)
s_axil_bvalid           out    1
s_axil_bready           in     1
s_axil_araddr           in     12             AXI4-Lite read address (bytes)
s_axil_arvalid          in     1
s_axil_arready          out    1
s_axil_rdata            out    32
s_axil_rresp            out    2              OKAY (0) or SLVERR (2)
s_axil_rvalid           out    1
s_axil_rready           in     1
======================= ====== ============== ===============================================

The streams carry no TLAST, TKEEP or TUSER. Every beat is one record or one
result.

Venue record
------------

A venue beat carries one record. Fields are unsigned. Prices are in ticks and
sizes in lots. Reserved bits are ignored.

============ ========= ==============================================================
Bits         Field     Meaning
============ ========= ==============================================================
[31:0]       symbol    symbol index, rejected unless below NUM_SYMBOLS
[95:32]      sequence  venue sequence number, 64 bits
[127:96]     bid_price bid price
[159:128]    ask_price ask price
[183:160]    bid_size  bid size, zero means no bid
[191:184]    reserved
[215:192]    ask_size  ask size, zero means no ask
[223:216]    reserved
[224]        clear     remove the venue's quote for the symbol
[225]        heartbeat liveness only, every other field ignored
[255:226]    reserved
============ ========= ==============================================================

A record with neither flag is an update. It replaces the venue's quote for the
symbol with the record's prices and sizes. The quote's time is the record's
stamp, which is the value of ``time_ns`` in the cycle the beat was accepted on
the venue port.

Venue port behaviour
--------------------

``venue_tready`` is low during reset and during table initialization, and high
at every other time. It is never used to push back on a venue. A beat that
cannot be stored is dropped and counted (see Overflow), so a venue never waits
on another venue.

Every accepted beat is classified exactly once as accepted, rejected or
dropped, and the matching counter of its venue is incremented. A beat accepted
in cycle t is classified in cycle t + 3. Its counter, MAX_DEPTH, a GAP bit
that it sets and a RESYNC request that it takes up all change in that cycle.

Validation
~~~~~~~~~~

Each venue keeps an expected sequence number. The first non-heartbeat record
after reset sets it. After a RESYNC request for the venue, the first
non-heartbeat record accepted in or after the first cycle of the write
response sets it again. Either record sets it whether or not it is then
rejected by a later check. Sequence arithmetic wraps at 64 bits. The checks
are applied in this order to every non-heartbeat record:

1. The sequence number is behind the expected one (``sequence < expected``,
   compared as unsigned 64-bit numbers). The record is rejected and the
   expected number is unchanged.
2. Otherwise the expected number becomes ``sequence + 1``. If the sequence
   number was ahead of the expected one (and the record does not set it after
   reset or RESYNC), a gap is noted for the venue.
3. The symbol is not below NUM_SYMBOLS. The record is rejected.
4. An update whose bid price is not below its ask price while both sizes are
   nonzero crosses itself. The record is rejected.
5. Otherwise the record is valid and is stored.

A heartbeat is always valid, is never stored and does not touch the expected
number or a pending RESYNC. A valid record, heartbeat or not, refreshes the
venue's liveness (see Staleness), also when it is then dropped. A rejected
record does not, so a venue whose numbering has gone wrong turns stale instead
of keeping its old quotes eligible.

Gap marker
~~~~~~~~~~

A venue's gap is noted when a sequence number is ahead and when one of its
beats is dropped. The next entry stored for the venue carries the gap marker,
and the note is cleared when that entry is stored. A record that is ahead is
itself that entry when it is stored. Each noted gap also sets the venue's
sticky bit in GAP. A gap noted in the cycle a GAP write clears the same bit
leaves the bit set. A gap-marked op always publishes a beat with the gap flag,
even when its result equals the last published one.

Overflow
~~~~~~~~

Each venue owns RESERVED_DEPTH reserved entries, which hold its oldest stored
entries. When they are full, or while the venue still has older entries on its
overflow path, a new entry goes to the venue's spill register and from there to
the shared pool of POOL_DEPTH entries. The overflow path consists of the spill
register, the venue's pool entries and a refill in flight. A venue's entries
are always issued in the order they were accepted.

When a venue has no pool entry and no refill in flight, and its reserved
entries had room for two entries in the cycle before, its spill register's
entry moves straight to the reserved entries instead of the pool. A refill of
the entry written to the pool in the cycle before lands in the cycle of the
refill, one cycle early, when no other refill lands then. Each gap in a
venue's arrivals therefore takes one cycle off its overflow path until it
writes to its reserved entries directly again.

A valid record is dropped when it cannot go to the reserved entries and either
the spill register is occupied (and its entry is not written to the pool or
moved in that cycle) or the venue's entries on the overflow path would exceed
POOL_LIMIT[v]. A venue whose egress is held therefore stores at most
RESERVED_DEPTH + POOL_LIMIT[v] entries while the pool has room. The spill
register waits for a pool write slot, which is granted round-robin among the
venues whose spill register is occupied. A venue spilling alone therefore
writes in every cycle, and a spill register waits at most NUM_VENUES cycles
while a pool entry is free. A
POOL_LIMIT lowered below a venue's current use stops new spills only, and
entries already in the pool stay. A pop frees its reserved entry from the next
cycle. Dropping never changes another venue's storage or timing.

The venue's depth is the number of its stored entries that have not yet been
issued, in the reserved entries and on the overflow path. MAX_DEPTH records
its largest value.

Ordering and fairness
---------------------

Slots and credits
~~~~~~~~~~~~~~~~~

After initialization, a cycle is a slot when the issue stage has room in the
egress path (see Egress). Cycles without room are held and are not slots.
Every eighth slot carries a sweep op while a sweep is active, and the other
slots carry live ops.

Each venue v keeps a credit balance in 1/256 units. It starts at
``256 * CREDIT_MAX[v]`` after reset. Every slot, live or sweep, adds SHARE[v],
and the balance is capped at ``256 * (CREDIT_MAX[v] + W)``, where W is the
number of the venue's entries that are releasable at the start of the cycle
(see Tokens and keys), the one whose token is released in that cycle included.
A venue therefore keeps what it earns while its entries wait for room in its
leaf FIFO, and the cap falls back to ``256 * CREDIT_MAX[v]`` once it has
released them. Once a commit has copied the configuration (see COMMIT),
the cap uses the new CREDIT_MAX, so a lower CREDIT_MAX cuts the balance to
``256 * (CREDIT_MAX[v] + W)`` with the new value. A token's
kind is decided on the balance at the start of the cycle, and its payment and
that slot's SHARE are applied together before the cap. Held cycles and
initialization cycles earn nothing. The
shares must add up to no more than 224, so that credits never exceed the seven
live slots in eight while a sweep runs. A commit that breaks this is refused
(see COMMIT).

Tokens and keys
~~~~~~~~~~~~~~~

A venue releases one token for each entry that has reached its reserved queue,
in order, never for an entry still on the overflow path. An entry accepted in
cycle t that goes straight to its reserved queue becomes releasable in cycle
t + 3. A token released while the venue has at least 256 credit units pays 256
and is a credit token. Otherwise it is a spare token. Each tree has a FIFO of
two tokens at every leaf, and a venue releases a token in every cycle in which
it has a releasable entry and its leaf FIFO in that token's tree has room.
Nothing else holds a release back.

A venue is backlogged in a cycle when it has entries on its overflow path,
its next entry to release came through the overflow path, or it holds spare tokens
(released and not yet granted). It is also backlogged in the cycle after any
cycle in which it was backlogged and had an entry waiting for its release, so
it stays backlogged until the cycle after the first cycle in which it was
backlogged with nothing to release.

A token's key is the stamp of its entry. The tokens of a backlogged venue are
keyed by the later of the stamp and the value ``time_ns`` had three cycles
before the release. That value is the stamp of a beat that becomes releasable
in the same cycle, so a backlogged venue can neither use the age of its
backlog to pass a fresh token nor carry a key older than a token released
after it. An entry that was releasable while its venue was
backlogged is keyed this way even when its venue has emptied its overflow path
and holds no spare token by the time of its release, because its tree may have
passed younger tokens in the meantime. An entry that came through the overflow path is
keyed this way too, because it is its venue's next entry to release when it is
released. A token keyed by its stamp because its venue was not backlogged is
on time, and every other token is late.

A spare token is not granted while a credit token that its venue released on
time is still in the credit tree. A grant pops the venue's oldest entry, which
would then be the entry of that credit token, ahead of older conforming entries
that may still be climbing the credit tree. The spare root waits until the
credit token has been granted. Because both trees have the same depth and a
venue releases its spare tokens after its on-time credit tokens, the spare
token normally reaches its root after the credit token has been granted.

Grant order
~~~~~~~~~~~

In every live slot the oldest credit token is granted, ties going to the lower
venue number. Only when no credit token can be granted is the spare root's
token granted. A grant issues the venue's oldest stored entry, whichever token
was granted, so each venue's entries are always issued in arrival order. With
no other traffic, an entry accepted in cycle t reaches the grant stage in cycle
t + 8: its token is released in cycle t + 3 and passes the leaf FIFO and the
four tree levels in one cycle each.

A venue is conforming over an interval when, throughout it, it is not
backlogged, no entry that came through the overflow path waits in its reserved queue,
none of its late credit tokens is in the credit tree, and every token it
releases is a credit token. A token released within such an interval is a
conforming token. The Order guarantee speaks of entries whose venue is
conforming from their acceptance until the release of their token. An entry
accepted while its venue conforms but released after the venue has started to
spill is keyed as backlogged and is not covered. With egress never held,
every cycle after initialization is a slot, and a venue that never has more
than RESERVED_DEPTH entries waiting and whose arrivals in every window of n
cycles since initialization number at most
``CREDIT_MAX[v] + (n - 1) * SHARE[v] / 256`` is conforming throughout. The
window counts n - 1 slots because the arrival in its last cycle finds only
the SHARE of the slots before it. Such a
venue has the credit for each of its tokens when the token's entry becomes
releasable, and because the cap grows by 256 for every releasable entry, it
still has it when a full leaf FIFO delays the release.

The sequencer guarantees the following while the time input increases in every
cycle. A cycle in which it does not increase takes out of the guarantees every
entry accepted before that cycle, and every live slot from that cycle on in
which the oldest entry stored and not yet granted is one of those. The
guarantees are:

* Order. Among conforming venues, an entry with an earlier stamp is issued
  before one with a later stamp. Equal stamps go to the lower venue number.
* Isolation. Between the release of a conforming token and its grant, the
  live slots granted to anything other than older conforming tokens number at
  most ``(L + 2) + (2L + 2) * N``, where L = 4 is the number of tree levels and
  N the number of venues that are not conforming at some time between the
  release and the grant. With one flooding venue this is 16 slots. The bound
  allows for the tokens a non-conforming venue can hold in its leaf and in the
  node FIFOs on its path. It is measured by the testbenches and asserted in
  simulation. The proof at 4 venues is bounded (see the README's proof table).
* Work conservation. No live slot is left idle while an entry that was
  accepted 8 or more cycles earlier is stored and has not yet been granted.
  The 8 cycles are the latency to the grant stage given above. At the 4 venues
  and 2 tree levels of the proofs this latency is 6 cycles.

With the time input standing still, equal keys go to the lower venue, so a
venue can wait for as long as lower venues keep sending, and a live slot can
then be idle while its entry waits.

Entries of non-conforming venues are issued in an order that this document
leaves free, apart from each venue's own arrival order. A checker of the egress
stream must then accept any order that keeps every venue's own entries in
arrival order, keeps conforming venues in stamp order among themselves, and
issues every stored entry exactly once. When every venue is conforming and the
time input increases in every cycle, the issue order is exactly stamp order
with ties to the lower venue.

Consolidation
-------------

Selection function (nbbo)
~~~~~~~~~~~~~~~~~~~~~~~~~

A venue's side is eligible when the venue is in the op's effective mask and the
side's size is nonzero. The best bid is the eligible bid with the highest
price and the best ask the eligible ask with the lowest price. Equal prices are
settled by the tie rule of the op:

============== ================== =====================================================
TIE_RULE value Name               Preference after price
============== ================== =====================================================
0              SIZE_TIME_RANK     larger size, then earlier quote time, then lower rank
1              TIME_RANK          earlier quote time, then lower rank
============== ================== =====================================================

Equal ranks fall back to the lower venue number, so the order is total. A side
with no eligible venue is invalid and its price, size and venue are zero. When
both sides are valid, the market is locked if the bid price equals the ask
price and crossed if it is above it.

Montage function
~~~~~~~~~~~~~~~~

Each side's eligible venues are grouped by price. A group is a level with the
price, the sum of the group's sizes (28 bits) and a 16-bit mask of its venues.
Bid levels are ordered by descending price and ask levels by ascending price.
The first five levels are published. Levels past the number of distinct
eligible prices are empty, with every field zero. An ineligible venue never
contributes to a level, even when its price equals an eligible one. Locked and
crossed compare level 0 of both sides when both are nonempty.

Effective mask
~~~~~~~~~~~~~~

The effective mask is the active VENUE_MASK with the venues set in HALT and in
the stale set removed. Every op carries the effective mask, tie rule, rank
table and epoch as they stand in the cycle after its issue. A HALT write or a
commit therefore applies to every op issued from the cycle in which the write
takes effect (see Control port), and a change of the stale set that shows in
STALE in cycle T applies to every op issued from cycle T - 1.

Egress
------

Publishing
~~~~~~~~~~

Every op yields a result for its symbol. The result is published when it
differs from the last result published for the symbol, or when the op carries
a gap marker. The compared fields are, for nbbo, the valid bit, price, size and
venue of each side, and for montage, every field of the ten levels. The locked
and crossed flags, the cause and the stamp take no part. A published beat gets
the next output sequence number, starting from zero after reset and
incrementing by one for every beat. Init ops never publish.

The egress port holds TDATA and TVALID stable while TREADY is low. The issue
stage holds EGRESS_DEPTH + 1 credits for the egress path. Every live and sweep
op takes one when it is issued and returns it when its result is suppressed or
its beat is accepted on the egress port. A credit returned by a beat can be
used again from the second cycle after the beat is accepted. Init ops take no
credit. When the egress port is held, the issue stage stops, the queues fill
and then each venue drops its own overflow, so every venue sees the same
stall. No beat is ever dropped inside the block.

nbbo beat (256 bits)
~~~~~~~~~~~~~~~~~~~~

============ =============== ==============================================
Bits         Field           Meaning
============ =============== ==============================================
[63:0]       sequence        output sequence number
[79:64]      epoch           configuration epoch of the op
[95:80]      symbol          symbol index
[99:96]      cause_venue     venue of a live op, zero for a sweep op
[103:100]    bid_venue       venue of the best bid
[107:104]    ask_venue       venue of the best ask
[115:108]    flags           see Beat flags
[127:116]    reserved        zero
[159:128]    bid_price
[191:160]    ask_price
[215:192]    bid_size
[239:216]    ask_size
[255:240]    stamp_low       bits [15:0] of the live op's stamp, zero for a sweep op
============ =============== ==============================================

montage beat (1,024 bits)
~~~~~~~~~~~~~~~~~~~~~~~~~

============== =============== ==============================================
Bits           Field           Meaning
============== =============== ==============================================
[63:0]         sequence        output sequence number
[79:64]        epoch           configuration epoch of the op
[95:80]        symbol          symbol index
[99:96]        cause_venue     venue of a live op, zero for a sweep op
[107:100]      flags           see Beat flags
[127:108]      reserved        zero
[191:128]      stamp           stamp of the live op, zero for a sweep op
[192+76i+75:   bid level i     i = 0 to 4, best first
192+76i]
[572+76i+75:   ask level i     i = 0 to 4, best first
572+76i]
[1023:952]     reserved        zero
============== =============== ==============================================

A level holds the price in bits [31:0], the summed size in [59:32] and the
venue mask in [75:60].

Beat flags
~~~~~~~~~~

=== ========= ===================================================
Bit Name      Meaning
=== ========= ===================================================
0   bid_valid a best bid exists (montage: bid level 0 is nonempty)
1   ask_valid a best ask exists (montage: ask level 0 is nonempty)
2   locked    both valid and bid price equals ask price
3   crossed   both valid and bid price above ask price
4   live      the op was a live update or clear
5   sweep     the op was a sweep op
6   gap       the op carried a gap marker
7   reserved  zero
=== ========= ===================================================

Latency and throughput
~~~~~~~~~~~~~~~~~~~~~~

Latency is counted from the cycle a beat is accepted on its venue port to the
first cycle its result is valid on the egress port, with no other traffic and
TREADY high. It is 20 cycles in the nbbo build and 33 in the montage build:
the entry is granted 8 cycles after its acceptance (see Grant order), and its
result is first valid on the egress port 12 cycles (nbbo) or 25 cycles
(montage) after its grant, with TREADY high. The requirement's limits are 24
and 36 cycles. The block sustains one accepted update per cycle.

Initialization, sweeps and commits
----------------------------------

Reset and initialization
~~~~~~~~~~~~~~~~~~~~~~~~

rst_n must be held low for at least one cycle. Reset returns every register to
the value in the register tables, empties every queue, the pool, the sequencer
and the egress FIFO, sets the output sequence number and the epoch to zero, and
forgets every venue's expected sequence number. During reset no port accepts a
transfer: ``venue_tready``, ``s_axil_awready``, ``s_axil_wready`` and
``s_axil_arready`` are low, and ``egress_tvalid``, ``s_axil_bvalid`` and
``s_axil_rvalid`` are low.

After reset the block issues one init op per symbol, in symbol order, which
empties every venue's quote and the last published result of the symbol. This
takes NUM_SYMBOLS cycles plus the pipeline. The control port works from the
first cycle after reset. The venue ports open (``venue_tready`` high) and
STATUS.INIT_DONE is set once the last init op has been issued, from cycle
NUM_SYMBOLS when the first cycle after reset is cycle 0. Every venue is fresh
when initialization finishes. The block has one clock domain, so there is no
partial reset.

Sweep
~~~~~

A sweep recomputes every symbol under the current effective mask. It starts
after every accepted commit and every change of the effective mask. A start
while a sweep runs restarts it from its current symbol, and the sweep ends
once NUM_SYMBOLS sweep ops have been issued after the latest start, so a sweep
that starts at symbol p ends after symbol p - 1 and the next one begins at p
again. The first sweep begins at symbol 0. A sweep op issued in the cycle of a
start counts toward the earlier sweep. A sweep op takes every eighth slot,
writes nothing to the table and publishes like any other op. A commit or mask
change during initialization starts no sweep, because the init ops cover every
symbol. A mask change reaches all 8,192 symbols within 66,000 cycles.

COMMIT
~~~~~~

A write of 1 to COMMIT checks the shadow set. When the shadow SHARE values add
up to more than 224, or a shadow CREDIT_MAX is above RESERVED_DEPTH, the
commit is refused: COMMIT_ERROR is set and nothing else changes. Otherwise the
whole shadow set is copied to the active set in the cycle in which the write
takes effect, the epoch is incremented (wrapping at 16 bits), COMMIT_PENDING
is set and a sweep starts. Ops issued in the cycle of the copy and later carry
the new epoch and the new set. COMMIT_PENDING clears when every op issued
before the copy, or in the cycle of the copy, has left the block, as a beat
accepted on the egress port or as a suppressed result. It clears in the second
cycle after the last of these beats is accepted, or in the cycle in which the
last of these suppressed results would have been first valid on an idle
egress, whichever is later. When no such op is in the block, it is set
during the one cycle after the copy only. Once it is clear, no
beat of an older epoch can appear. A commit while COMMIT_PENDING is set
extends it to the ops issued before the newer commit.

Staleness
~~~~~~~~~

Each venue's liveness time is set to the value of ``time_ns`` in the cycle the
last init op is issued, and to the stamp of every valid record of the venue
(heartbeats included). A venue is stale when the active STALE_TIMEOUT is
nonzero and ``time_ns`` minus its liveness time is above STALE_TIMEOUT. The
stale set follows that condition with a lag. In cycle T it compares
``time_ns`` of cycle T - 3 with the liveness time set by the valid records
accepted up to cycle T - 6, against the STALE_TIMEOUT active in cycle T - 2. A
stale venue is removed from the effective mask, which starts a sweep, and
becomes fresh again through its next valid record.

Control port
------------

The control port is an AXI4-Lite slave with 32-bit data and a 4 KiB address
space. A write is accepted when its address and data are both valid, and the
slave keeps at most one write and one read in progress. When a read and a
write are offered in the same cycle the write is accepted first, and the read
in a later cycle. A write takes effect at the end of the cycle after it is
accepted, and its response is valid from the next cycle. Address bits [1:0]
are ignored. Writes to read-write registers honour WSTRB byte by byte. For
action registers (COMMIT, RESYNC, COUNTER_CLEAR and the write-one-to-clear
registers) a byte with its strobe low is taken as zero.

An address that is not in the tables below returns SLVERR. A read then returns
zero and a write has no effect. A write to a read-only register also returns
SLVERR and has no effect.

A read returns the register's value at the end of the cycle in which the read
address is accepted, so a change made in that cycle is included. Where this
document speaks of a register's value in cycle T, as for the stale set or the
active set, it means the value held during cycle T, which a read accepted in
cycle T - 1 returns. A counter event, a status change or an update of a
write-one-to-clear register in a later cycle shows in the next read.

Registers
~~~~~~~~~

======== ============== ====== ============ ==============================================
Address  Name           Access Reset        Description
======== ============== ====== ============ ==============================================
0x000    ID             RO     0x475A0100   [31:16] block code 0x475A, [15:8] major and
                                            [7:0] minor version, 1.0 in this release
0x004    BUILD          RO     see text     [0] build, [15:8] NUM_VENUES, [31:16] NUM_SYMBOLS
0x008    COMMIT         WO     0            [0] write 1 to commit the shadow set
0x00C    STATUS         RO     0            [0] INIT_DONE, [1] COMMIT_PENDING,
                                            [2] SWEEP_ACTIVE, [3] COMMIT_ERROR
0x010    EPOCH          RO     0            [15:0] active epoch
0x014    HALT           RW     0            [15:0] halted venues, live
0x018    STALE          RO     0            [15:0] stale set
0x01C    GAP            W1C    0            [15:0] sticky gap bits
0x020    COMMIT_ERROR   W1C    0            [0] sticky refused-commit bit
0x024    RESYNC         W1S    0            [15:0] the next record of each set venue sets
                                            its expected sequence number; reads show
                                            requests still waiting
0x028    OUT_SEQ_LO     RO     0            [31:0] of the next output sequence number;
                                            the read captures [63:32] for OUT_SEQ_HI
0x02C    OUT_SEQ_HI     RO     0            [63:32] captured by the last OUT_SEQ_LO read
0x030    COUNTER_CLEAR  WO     0            [15:0] clear every counter of each set venue
======== ============== ====== ============ ==============================================

COMMIT, RESYNC and COUNTER_CLEAR read as zero, apart from the pending RESYNC
requests. At 8,192 symbols BUILD reads 0x20001000 in the nbbo build and
0x20001001 in the montage build.

Configuration sets
~~~~~~~~~~~~~~~~~~

The shadow set is at base 0x400 and is read-write. The active set is at base
0x600 and is read-only. Both have the layout below, with venue v at the offset
plus 4v. Reset puts the same values in both sets.

========== ============== ======= ============ ============================================
Offset     Name           Bits    Reset        Description
========== ============== ======= ============ ============================================
0x000      VENUE_MASK     [15:0]  0xFFFF       configured venues
0x004      TIE_RULE       [0]     0            0 SIZE_TIME_RANK, 1 TIME_RANK
0x008      STALE_TIMEOUT  [31:0]  0            nanoseconds, zero disables staleness
0x040+4v   RANK[v]        [3:0]   v            venue rank, lower is preferred
0x080+4v   SHARE[v]       [8:0]   14           credit per slot in 1/256 units
0x0C0+4v   CREDIT_MAX[v]  [4:0]   8            credit cap in whole credits
0x100+4v   POOL_LIMIT[v]  [9:0]   32           pool entries the venue may hold
========== ============== ======= ============ ============================================

Unused bits of these registers read as zero and ignore writes.

Counters
~~~~~~~~

The counters of venue v are at 0x800 + 32v. Each 48-bit counter is read as a
low word and a high word. A read of any low word captures bits [47:32] of that
counter into one capture register shared by every counter, and a read of any
high word returns that capture register. Read the low word first.

====== ================ ====== ===== =============================================
Offset Name             Access Reset Description
====== ================ ====== ===== =============================================
0x00   ACCEPTED_LO      RO     0     stored records and heartbeats, bits [31:0]
0x04   ACCEPTED_HI      RO     0     capture register, bits [47:32]
0x08   REJECTED_LO      RO     0     rejected records, bits [31:0]
0x0C   REJECTED_HI      RO     0     capture register
0x10   DROPPED_LO       RO     0     dropped records, bits [31:0]
0x14   DROPPED_HI       RO     0     capture register
0x18   MAX_DEPTH        RO     0     [9:0] largest depth since reset or clear
0x1C   reserved         RO     0
====== ================ ====== ===== =============================================

Requests that meet
------------------

=============================================== ==========================================================
Case                                            Outcome
=============================================== ==========================================================
COUNTER_CLEAR and a counter event, same cycle   the clear wins; the event is not counted, and MAX_DEPTH
                                                restarts from zero and tracks depth from the next cycle
COMMIT and a shadow write                       cannot meet, because writes are taken one at a time;
                                                a commit copies every shadow write accepted before it
Read and write offered in the same cycle        the write is accepted first
Read of a register that changes in that cycle   returns the value after the change
HALT change during a sweep                      the effective mask changes, so the sweep restarts
                                                from its current symbol
Commit during a sweep                           the sweep restarts from its current symbol
Stale set and HALT change in one cycle          one restart
Second commit while COMMIT_PENDING is set       COMMIT_PENDING covers every op before the newer commit
RESYNC and a record of that venue               the request applies to the first non-heartbeat record
                                                of the venue accepted in or after the first cycle of
                                                the write response
Several venues accepted in the same cycle       equal stamps; conforming ones are issued lower venue first
Sweep op and live op on one symbol              applied in issue order; the order between them is free
Ops on one symbol in any cycles                 applied in issue order; each op's result includes every
                                                earlier op on the symbol and the op itself
Ops on one symbol within a few cycles           each is compared with the result published by, or cleared
                                                by the init op of, the op on the symbol issued before it
Read of OUT_SEQ while beats wait in the FIFO    returns the number the next published beat will get;
                                                beats still in the egress FIFO hold lower numbers
=============================================== ==========================================================

Error cases
-----------

================================================ =================================================
Case                                             Outcome
================================================ =================================================
Symbol not below NUM_SYMBOLS                     rejected, counted
Update crossing itself (bid not below ask)       rejected, counted
Sequence number behind the expected one          rejected, counted
Sequence number ahead of the expected one        stored with the gap marker, GAP bit set
No room for a valid record                       dropped, counted, next stored entry gap-marked,
                                                 GAP bit set
Heartbeat with other flags or fields             other fields ignored
Clear and heartbeat both set                     treated as a heartbeat
Refused commit                                   COMMIT_ERROR set, nothing else changes
Unmapped address, write to a read-only register  SLVERR, no effect, reads return zero
``time_ns`` decreasing                           not allowed; ordering is then undefined
================================================ =================================================
