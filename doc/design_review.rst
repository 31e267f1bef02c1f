Design review
=============

The plan of the block was reviewed before design work by reviewers who had
only the requirements and the plan. They worked concrete cases through it and
reported the faults they could show. A second review of the plan, also by
reading alone, added the R2 cases. Every DR and R2 row held for the plan as it
was written.

Later changes to the design's structure were reviewed the same way. R3-1 and
R4-1 are faults found in the design, and R5-1 records a review of the
registered merge node that found none. The R6 rows are faults in the
specification's sequencer promises, found by top-level tests written from the
specification alone. The R7 rows are faults of the sequencer found by
reasoning about its keying rules and reached by directed unit tests and a
bounded search, and R7-3 is a hang that the first fix of them brought in. The
R8 rows are faults of the sequencer and the overflow path found by the
top-level tests of work conservation, by a review of the fixes of R8-1 to
R8-3 that worked cases through the design (R8-4 to R8-7), and by the bounded
work conservation check (R8-9 to R8-11).

The fix named in each row is the one the design carries, apart from DR-5,
whose fix R2-2 replaced, R7-1 to R7-3, whose fixes R8-1 replaced, and the
leaf floors of R8-3, R8-4 and R8-10, which R8-11's fix replaced. The last
column names the test, proof or assertion that exercises the case, and what
it showed when it was last run.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - An older entry waits in the spill register while a pop frees a
       reserved slot, and a newer entry of the same venue for the same symbol
       goes straight to the reserved queue. The newer quote is applied first
       and the table keeps the older one. Counting a refill as landed when it
       is issued has the same effect.
     - serious
     - New entries take the overflow path while the spill register is
       occupied, the venue has pool entries or a refill is in flight. A
       refill reserves its slot when issued and lowers the pool count when it
       lands.
     - ``unit_ingress`` cases ``spill_waits_newer_arrives`` and
       ``last_refill_meets_arrival`` with the ingress checker's direct-write
       assertion; top-level ``pool_fill_running``. Pass.
   * - DR-2
     - A flooding venue lives in the pool, and each refill needs the link
       word read by the one before. A two-cycle macro read limits it to one
       refill in two cycles, so it cannot reach 59% of slots.
     - serious
     - Link array and free list are flops with a one-cycle chase. Tokens are
       released only for entries already in the reserved queue.
     - ``unit_ingress`` case ``pool_refill_rate`` (one refill a cycle);
       top-level ``isolation_loaded`` (venue 0 at 0.604 of slots). Pass.
   * - DR-3
     - One pending flag per subtree is shared by both trees. A flooding
       venue always has unreleased entries, so its flag blocks the credit tree
       and conforming tokens never reach the root. Two sibling venues in
       different trees can block each other forever.
     - serious
     - Each tree has its own pending flag per subtree. It is set by a token
       in a node below, or by a leaf with an unreleased entry and at least
       one credit (credit tree) or less than one credit (spare tree).
     - Sequencer checker and the work-conservation proof
       (``formal/sequencer``); ``unit_sequencer`` case ``isolation``. Pass.
   * - DR-4
     - A flooding venue with share 151 carries the stamps of a backlog about
       450 cycles old, so its credit tokens beat every fresh conforming token
       and a conforming burst waits about 69 cycles longer than unloaded.
     - serious
     - A backlogged venue keys its tokens by the later of the stamp and the
       current time (see R2-1 for the time used).
     - ``unit_sequencer`` case ``isolation``; top-level ``isolation_loaded``
       against ``isolation_baseline``. Pass.
   * - DR-5
     - Sweep slots earned credit, so credits exceeded the live slots under a
       sweep at full load, and conforming queues grew until they dropped.
     - serious
     - The plan earned credit only in live slots and refused commits with
       shares above 256. R2-2 showed that this is not enough, and its fix
       replaced this one.
     - As for R2-2: ``unit_sequencer`` case ``sweep_credit``; top-level
       ``isolation_during_sweep`` (no conforming drop) and
       ``refused_commit``. Pass.
   * - DR-6
     - A venue replaces its own bid while nothing else is in flight. The
       merge took every column from forwarding or the RAM, so the row kept
       the old bid and the result was suppressed.
     - serious
     - After forwarding, the op's own column is replaced by its new value
       (empty for a clear, every column for an init).
     - Table forwarding proof (own column included); table checker;
       top-level ``replace_own_quote``. Pass.
   * - DR-7
     - A dropped beat is followed by a gap-marked entry for a symbol where
       the venue is not at the top. The result equals the last published one
       and is suppressed, so the loss never shows on the egress port.
     - serious
     - A gap-marked op always publishes with the gap flag.
     - Top-level ``drop_gap_marker`` and ``pool_fill_running`` (every
       missing beat is a counted drop, ended by a gap-flagged beat). Pass.
   * - DR-8
     - A one-entry pool list is appended while it is refilled, or a spill
       meets an empty free list in the cycle a refill frees an entry.
       Read-during-write returns the old word and an entry is lost.
     - minor
     - Both cases are bypassed, and a checker asserts that no pool array sees
       an unbypassed same-word read and write.
     - Ingress checker (no unbypassed same-word pool access);
       ``unit_ingress`` case ``one_entry_list``. Pass.
   * - DR-9
     - The nbbo change check compared the locked and crossed flags, which
       need a dependent compare in the same stage. The montage merge had no
       stage for its adjacent-price flags.
     - minor
     - Flags take no part in the change check. The montage has one
       run-marking stage, for 33 cycles against 36.
     - Top-level ``locked_crossed``; montage proof; montage latency 33
       cycles in ``latency_isolated_montage``. Pass.
   * - DR-10
     - The egress FIFO macro has a two-cycle read, so holding TDATA under
       backpressure at full rate needs an output register, which the issue
       credit did not count.
     - minor
     - A beat that finds the FIFO RAM empty, with no read in flight,
       bypasses it into a four-beat head buffer that drives the port. The
       issue credit is EGRESS_DEPTH + 1, which the RAM and the head buffer
       always hold.
     - Egress FIFO proof and checker; top-level ``flood_backpressure`` and
       ``throughput_random_20k``. Pass.
   * - R2-1
     - A flooding venue's token keyed with the current time passes a node
       before an older conforming token gets there, waits at the root and is
       then passed by a younger conforming token, so the quote stamped 99 is
       applied before the one stamped 98.
     - serious
     - Backlogged tokens are keyed with the time input delayed by the fixed
       ingress latency, which is the stamp of a beat releasable in that
       cycle.
     - ``unit_sequencer`` case ``flood_key``; top-level
       ``pool_flood_pairs``; the order proof and its keying rule, which fail
       when the old keying is put back (planted faults P01 and P02). Pass.
   * - R2-2
     - Under the isolation load with shares adding up to 256, a sweep of
       65,536 cycles earns conforming venues too little credit, and they lose
       about 1,700 quotes to the flood.
     - serious
     - Credit is earned in sweep slots too, and commits with shares above 224
       are refused, so the shares fit seven slots in eight.
     - ``unit_sequencer`` case ``sweep_credit``; top-level
       ``isolation_during_sweep`` (no conforming drop) and
       ``refused_commit``. Pass.
   * - R2-3
     - With a full pool, a refill reads an entry and frees it in the same
       cycle, and the free-list bypass hands it to a spill that writes the
       word during the read. The behavioral RAM returned old data, so no
       simulation showed it.
     - serious
     - A freed entry reaches the free list and its bypass only in the cycle
       after its data read. The RAM model corrupts a same-address read and
       write, so any dependence fails in simulation.
     - ``unit_ingress`` case ``collision_full_pool`` and the RAM collision
       assertion; top-level ``pool_fill_running``. Pass.
   * - R2-4
     - A venue whose feed handler restarts its numbering is rejected for
       every record until reset, while staleness, driven by accepted beats,
       keeps its frozen quotes eligible.
     - serious
     - A per-venue RESYNC request lets the next record set the expected
       number, and only valid records refresh liveness.
     - ``unit_ingress`` case ``resync``; top-level ``resync_restart`` and
       ``stale_lockout``. Pass.
   * - R2-5
     - In the montage, an ineligible venue sorted next to an eligible one at
       the same price is merged into its level, because run marking looks
       only at prices.
     - serious
     - An eligible bit travels through the sorter, runs break where it
       changes, and ineligible runs are dropped in compaction.
     - Montage proof at 4 venues; top-level ``montage_halted_same_price``. Pass.
   * - R2-6
     - A lock entry expires when its write reaches the RAM, but an op that
       read the old row in the write cycle merges later and misses the
       write. The publisher's window has the same hole, so a result can be
       wrongly suppressed.
     - serious
     - Lock entries live until every op whose read was issued up to the
       write cycle has passed the merge stage, and the same holds for the
       publisher's change check.
     - Table forwarding proof; publisher proof and checker; top-level
       ``undo_within_pipeline`` and ``same_symbol_alignments``. Pass.
   * - R3-1
     - The sequencer gained a second way for a lone head to pass a pending
       sibling: each subtree keeps the oldest key that can still enter it,
       loaded while it is empty. Reviewed alone, this rule held, but the case
       showed that the last entry refilled from the pool is released after
       its venue's overflow path has emptied, so it was keyed with its old
       stamp and issued after a younger conforming entry.
     - serious
     - A refilled entry keeps its venue backlogged until it is released, so
       it is keyed late. The specification ties the order guarantee to
       entries accepted while the venue conforms.
     - ``unit_ingress`` cases ``last_refilled_held`` and
       ``last_refilled_back_to_back``; ingress checker assertion that a
       refilled entry is always released backlogged; the keying rule of the
       order proof, which fails when the old keying is put back (planted
       fault P03); top-level ``refill_released_late`` and
       ``refill_released_late_montage``, in which a venue holding only credit
       tokens releases refilled entries after its overflow path has emptied
       while conforming venues offer younger entries, and the testbench fails
       unless such a release happens. Pass.
   * - R4-1
     - Found by reading the RTL. With the egress port held, ten beats of
       epoch 0 wait in the block when COMMIT is written. The sweep that the
       commit starts issues ops whose results are unchanged, and each returns
       its credit at once. The control block counted those returns against
       the older ops, so COMMIT_PENDING cleared while the ten old beats were
       still queued.
     - serious
     - The publisher reports each checked op, each published beat and each
       beat leaving the port. The control block counts the older ops until
       they pass the change check and the older beats until they leave, both
       in issue order.
     - Top-level ``commit_pending_held`` and ``commit_pending_clears``. Pass.
   * - R5-1
     - The sequencer merge node was changed to register its pop decision a
       cycle ahead, from every value that each child head can take next, and
       a backlogged leaf now takes the delayed time as its key without a
       compare. The review worked pushes into a child in the cycle its head
       is popped, a push into an empty child beside a held head, both
       children loading at once, a full output FIFO, the lone-head pass with
       a clear time loading, reset release, equal stamps, a venue entering
       and leaving backlog, a refilled entry and a time input standing still.
       No case failed.
     - none
     - No fix needed. The grants equal those of the earlier node only while
       the time input never decreases, which the specification requires.
     - Node checker assertions that each registered decision equals the
       compare of the current heads, and the leaf checker assertion that no
       releasable entry is stamped after the delayed time; a side-by-side run
       of the earlier and the new node and tree on random traffic
       (4.1 million cycles, no mismatch); sequencer unit tests and the
       top-level ordering and isolation tests. Pass.
   * - R6-1
     - Venue 3 floods, spills into the pool and stops. While refilled
       entries still wait in its reserved queue it sends one entry within its
       share, and three other venues then send later-stamped entries. The
       specification called venue 3 conforming, because nothing was on its
       overflow path, so its entry had to leave first, but it waits behind
       its own refilled entries, which are keyed at their release.
     - minor
     - Specification only. A venue with an entry from the pool still waiting
       in its reserved queue is not conforming. No design can issue the fresh
       entry first, because each venue's entries leave in arrival order.
     - Top-level ``refill_fresh_order`` and ``refill_fresh_order_montage``.
       Pass under the corrected rule, and the fresh entry is not covered.
   * - R6-2
     - Venue 3 sends entries within its share, and then more, which spill
       before the earlier entries' tokens are released. Those tokens are keyed
       as backlogged, so later-stamped entries of conforming venues pass them,
       although the entries were accepted while the venue conformed.
     - minor
     - Specification only. The order promise covers entries whose venue
       conforms from their acceptance until the release of their token. The
       keying is left as it is, because keying such tokens by their stamp
       would let a flooding venue use the age of its first burst.
     - Top-level ``spill_after_accept_order`` and
       ``spill_after_accept_order_montage``. Pass under the corrected rule,
       and the first burst is not covered.
   * - R6-3
     - Four venues each send their full CREDIT_MAX of entries and then more.
       A later token of a conforming venue waits behind their older credit
       tokens, 53 other grants against a bound of 46, when those tokens are
       counted as grants of non-conforming venues.
     - minor
     - Specification only. A token released while its venue conforms is a
       conforming token, and N counts the venues that are not conforming at
       some time between the release and the grant.
     - Top-level ``credit_burst_isolation`` and
       ``credit_burst_isolation_montage``. Pass. The port checker cannot
       tell when a token is released, so it leaves the bursting venues' older
       tokens out of the count and counts no grant here. The sequencer
       checker's isolation assertion, which reads the tokens inside, held.
   * - R7-1
     - Venue 9 spends its last credit on an entry and releases a spare token
       for its next entry while the credit token still climbs. The spare
       token is granted in a slot where the credit root is empty and pops
       venue 9's oldest entry, which is the conforming one, ahead of an older
       conforming entry of venue 8.
     - serious
     - A spare token released while an on-time credit token of its venue
       waits is held at the leaf until that token is granted.
     - Unit test ``unit_sequencer_spare_after_conforming`` (failed before
       the fix), ``a_entry_order`` in ``sequencer/seq_order``, which follows
       the watched entry as well as its token, and the cover
       ``c_spare_parked``. Pass.
   * - R7-2
     - Venue 1's pool entry is refilled and its direct entries are released
       behind it while older tokens hold the root. The pool entry's issue
       makes venue 1 conform again, and a fresh conforming token of venue 2
       waits for 7 of venue 1's older tokens with N = 0, against a bound of
       6.
     - serious
     - A release keyed by its stamp waits while a late credit token of its
       venue waits. A venue that holds spare tokens and is not backlogged
       releases no credit token, and holds a spare token at the leaf while a
       late credit token waits.
     - Unit test ``unit_sequencer_conforming_again`` (failed before the fix)
       and ``a_counters`` in ``sequencer/seq_order``. Pass.
   * - R7-3
     - The first fix of R7-1 and R7-2 kept a leaf's request to its trees up
       while the leaf held a token back. With the egress stopped, venue 2's
       credit release waited for its spare grant, which waited at a merge
       node for venue 3's held spare token, which waited for venue 3's credit
       grant, which waited at the same node for venue 2's credit token. No
       root was valid again, and 40 accepted updates were never applied.
     - serious
     - A leaf asks its spare tree for a place only for a token that can
       enter at once, and a held spare token enters keyed as a fresh late
       token. The stamp-keyed wait applies to credit releases only, and a
       spare release in that case is held at the leaf instead.
     - Top-level ``egress_credit_stop_montage`` (hung before the fix) and
       ``egress_credit_stop``, the unit tests of R7-1 and R7-2, and the
       sequencer proofs. Pass.
   * - R8-1
     - Venue 4 alone sends 25 updates on consecutive cycles (SHARE 14,
       CREDIT_MAX 8). Its ninth token is a spare token, parked at the leaf
       until the last on-time credit token is granted, and then climbs the
       spare tree, and the venue releases no credit token while it holds
       spare tokens. Every switch between the two kinds costs about five
       idle slots, and the 25 beats leave over 50 cycles.
     - serious
     - No release is held back. A spare token enters its tree at once, and
       the spare root instead waits while its venue has an on-time credit
       token in the credit tree, which keeps R7-1's order. A venue with a
       late credit token in the credit tree is not conforming, which
       replaces the holds of R7-2. The fixes of R7-1 to R7-3 are replaced by
       these.
     - Top-level ``work_one_venue`` and ``work_one_venue_lengths`` in both
       builds (latency 45 and 58 cycles against 20 and 33 before the fix),
       unit test ``unit_sequencer_one_venue_burst``,
       ``unit_sequencer_spare_after_conforming`` and ``a_spare_hold`` in the
       sequencer checker. Pass.
   * - R8-2
     - Venues 0 to 7 send bursts of 10 updates at one a cycle every 100
       cycles. A leaf that cannot release raised its credit tree request
       anyway, which froze the clear time of its subtree, so lone heads on
       the path to the root waited for tens of cycles: 881 of 8,000 updates
       dropped and 2,984 idle cycles while old entries waited.
     - serious
     - A leaf requests a tree only for the token it pushes in that cycle. A
       venue stays backlogged while an entry that was releasable in a
       backlogged cycle waits, so a token released after such a wait is
       keyed late and never enters below a floor that its tree has passed.
     - Top-level ``work_eight_bursts``, ``work_random_0_9`` and
       ``work_random_1_09`` in both builds (drops and idle cycles before the
       fix), ``isolation_switching`` and ``isolation_shared_held`` at three
       seeds each in both builds with the isolation assertion on, and
       ``a_work_conserving``. Pass.
   * - R8-3
     - A subtree that is never empty keeps an old clear time, so a lone head
       on the other side waits for every younger token climbing there. A
       stream of venue 0 with a gap of a few cycles held a lone venue 8
       token at the root for that gap, with the root empty.
     - serious
     - The clear time is replaced by a floor per position, a cycle late:
       the older of the children's bounds, each child bounded by its head
       that stays (closed) or else by its own floor, and at a leaf the
       candidate's key or the fresh time. A lone head passes when its key is
       before the sibling's floor.
     - Unit test ``unit_sequencer_lone_head_floor``, the node checker's
       decision assertions, and the order and clear-order assertions of
       the sequencer checker. Pass.
   * - R8-4
     - Found by a review of the first floor. Venue 2 accepts an entry in
       cycle t and venue 0 one in cycle t + 1. Venue 2's lone head meets a
       left floor equal to its own key, the fresh time that the floor's lag
       looks back to, and waits a cycle, so slot t + 8 is idle. A head that
       had just climbed out of a subtree also stayed in that subtree's floor
       for a cycle, and so did a candidate released in the cycle its leaf
       floor was taken.
     - serious
     - A floor takes each child's head as it stays for the next cycle. A
       floor that no token not yet in sight can equal is open, and a right
       head equal to an open left floor passes. A leaf that has held a
       candidate floors at its candidate's key until it has none left.
     - ``throughput_random_20k`` (one idle cycle with the first floor) and
       the top-level tests of R8-2. Pass.
   * - R8-5
     - The specification promised work conservation only for a releasable
       entry whose token had reached the grant stage, and the checker and
       the proof asked for a grant only while a root held a token, so both
       would pass on a sequencer that never released a token.
     - minor
     - The specification states work conservation against the latency of 8
       cycles from acceptance to the grant stage (6 at the proofs' size),
       and ``a_work_conserving`` asserts exactly that from the stores of
       the ingress.
     - ``a_work_conserving`` in every simulation, which judges each idle
       live slot except one whose oldest waiting entry was accepted before
       a cycle, up to the slot's own, in which the time input did not rise,
       and ``sequencer/seq_work`` (see the README's proof table).
   * - R8-6
     - Found by the same review. With the time input standing still, equal
       keys go to the lower venue, so venue 8's lone head waited 400 cycles
       while venue 0 sent every 4 cycles within its share.
     - minor
     - Specification only. Work conservation is promised while the time
       input increases in every cycle, as Order and Isolation are, and a
       cycle in which it does not increase takes out of the guarantees the
       entries accepted before it and the live slots from it on in which the
       oldest waiting entry is one of those.
     - ``work_time_still`` on both builds: venue 14's lone head waits for
       venue 4's later update of the same stamp, and 5 live slots stay
       idle that ``a_work_conserving`` leaves unjudged, while every update
       is published once in its venue's order. Pass.
   * - R8-7
     - Found by the same review. Venue 1 (CREDIT_MAX 1, SHARE 64) sends one
       entry every 4 cycles and keeps to the arrival rule, while venues 2 and
       3 send 16 older entries each. Venue 1's tokens fill its leaf FIFO,
       its balance sits at the cap and loses what it earns, and it then
       releases a spare token, so an entry of venue 4 stamped later is
       issued before venue 1's.
     - serious
     - The balance is capped at ``256 * (CREDIT_MAX + W)``, where W is the
       venue's count of releasable entries, which its reserved queue
       reports. A venue then keeps what it earns while its releases wait,
       and one that keeps to the arrival rule with no more than
       RESERVED_DEPTH entries waiting is conforming throughout.
     - Top-level ``held_leaf_credit_kept`` and ``held_leaf_order_2``,
       ``_4``, ``_6`` and ``_8`` in both builds, which all failed before
       the fix, with the credit checker's ``a_balance_capped`` against the
       new cap. Pass.
   * - R8-8
     - Venue 3 drains a full pool alone while it keeps sending with one
       arrival in eleven skipped. The overflow path (spill register, pool
       write, pool read, landing) is a fixed pipeline 3 cycles longer than
       the direct path, and a venue leaves it only after an arrival gap of
       3 cycles, so once its stock of landed entries is used up each
       one-cycle gap is an idle live slot while an entry accepted 9 or 10
       cycles earlier waits on the overflow path.
     - serious
     - A spill register whose venue has no pool entry and no refill in
       flight moves its entry straight to the reserved entries, and a refill
       of the entry spilled in the cycle before lands from a copy of the
       spill data when no RAM read lands then. Both are keyed late. Each
       arrival gap takes a cycle off the path.
     - Top-level ``pool_drain_steps`` in both builds (three idle slots before
       the fix), unit ``pool_drain_gaps`` of the ingress, cover points
       ``cp_spill_move`` and ``cp_forward_land``, and the pool proof. Pass.
   * - R8-9
     - Found by the bounded work conservation check. A lone left head keyed
       4 waits at the root beside an open right floor of 3, although every
       token still to come on the right is keyed 4 or later and would lose
       the tie, while the spare root is refused for the same venue, so the
       slot is idle.
     - serious
     - Each merge node reads its right floor's open flag, and a lone left
       head passes an open right floor that it follows by one.
     - Unit test ``unit_sequencer_open_right_floor``, the node checker's
       ``a_take_left`` and the order proof. Pass.
   * - R8-10
     - Found by the same check after R8-9's fix. Venues 2 and 3 accept
       entries stamped 1, and venue 3 two more stamped 2 and 3. Venue 3's
       token loses the tie, its leaf FIFO fills and it holds its entry
       stamped 3 for a cycle. On releasing it the leaf floors at 3, because
       it cannot tell that no releasable entry follows, so venue 1's lone
       head keyed 5 waits at the root while its entry is 6 cycles old. Under
       ordinary traffic the same floor climbs to the root and holds a lone
       token of venue 12 for a cycle (``isolation_switching`` at seed 217,
       reduced to six records of four venues within their credit in
       ``work_tie_burst_lone_head``).
     - serious
     - The leaf reads its reserved queue's count of releasable entries and
       floors at the fresh time when the candidate it releases is the only
       releasable one.
     - Unit test ``unit_sequencer_held_right_floor`` and top-level
       ``work_tie_burst_lone_head`` and ``isolation_switching_217`` in both
       builds, which all failed before the fix, with ``a_work_conserving``
       on. Pass. The result of ``sequencer/seq_work`` is in the README's
       proof table.
   * - R8-11
     - Found by the same check after R8-10's fix. A venue releases its
       last credit token with entries behind it, so its leaf floors at that
       key, open, and in the next cycle it has no credit and sends its next
       entry to the spare tree. The node above the leaf takes the leaf's
       registered floor a cycle late, so that floor climbs beside the token
       that carries its key, and the root holds another venue's lone
       on-time credit token for a cycle on a floor two below its key. In the
       next cycle the credit root is empty and the spare root holds that
       venue's spare token back for its credit token, so the slot is idle
       while the venue's entry is 8 cycles old (6 at the proofs' size).
     - serious
     - A leaf has no floor register. The node above two leaves bounds a
       leaf that keeps no head by what the leaf does in that cycle. In the
       credit tree that is the key of the candidate it releases there, or
       else the fresh time, because a venue without credit keys every later
       credit token late. In the spare tree it is the key of the candidate
       it releases there, that key open when the candidate goes to the
       credit tree with a second releasable entry behind it, or else the
       fresh time. The key is split into the candidate's stamp register and
       the release time, and the release and fresh times only rank against
       keys, so every compare still starts at a register.
     - Top-level ``work_stale_credit_floor`` (the case above) and
       ``work_stale_credit_floor_left`` (the same on the root's left side)
       in both builds, unit ``unit_sequencer_stale_right_floor`` and
       ``sequencer/seq_work``, which all failed before the fix, with the
       order proof by k-induction and the isolation proofs. Pass.
       ``work_credit_gap_burst`` (a later entry stamped well after the
       released one) passed before the fix and passes.

Feed handler
------------

The feed handler's plan was reviewed the same way before design work, and the
FR rows below are its findings. The fix of each row is the one the design
carries, apart from FR-1, whose forced bound FR-7 changed, and FR-8, whose
cancel FR-9 replaced with a wait. The ordering and
replay rules were then model-checked in Murphi before the arbiter, window and
recovery were written (``make model``), and the cases the models found are
listed in the feed handler specification, section Protocol models. FR-7 to
FR-9 are faults found in the design after that, each checked again in the
models before the RTL was changed.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - FR-1
     - E = 1,000 and both lines lose 1,000 to 1,545. The next message, 1,546,
       is beyond the window and is held, so it never raised H. With H not
       above E there is no stall and no request, the forced loss from E up to
       H is empty, E never moves and the feed hangs. START_SEQ far behind the
       lines hangs the same way.
     - serious
     - A message held beyond the window raises H to n + 1. A forced loss moves
       E to the first present entry or the held message's bound, whichever is
       lower, and repeats until the message fits. Every loss, forced or not,
       is bounded by every held message. The bound is n - WINDOW/2 + 1 since
       FR-7.
     - Protocol models (cases M1, M2, M4, P6). ``unit_feed_core`` case
       ``held_beyond_window`` (beats [1,000, +291), [1,291, +255), then
       1,546) and ``plain_loss_bounded_by_held``. Top-level
       ``feed_both_lost_over_window`` and ``feed_start_far_behind``.
   * - FR-2
     - E = 100, 100 to 104 absent, 105 present. In the cycle the last retry
       expires, the late answer 100 is written into its slot while the
       drain's search, which does not yet see it, emits gap {100, 5} and moves
       E to 105. Slot 100 then stands for 612, so message 100 leaves as 612
       and the real 612 is dropped as a duplicate.
     - serious
     - Heads are checked against the E of the next cycle. A write landing
       during the search lowers its result, so the jump stops at it. A head
       that arrives in the commit cycle holds the jump for a cycle (FR-8,
       FR-9).
     - Protocol models (cases P1, P5, P7). ``unit_feed_core`` cases
       ``write_during_jump`` and ``write_during_search`` at every offset from
       2 cycles before to 8 after the decision. Top-level
       ``feed_answer_at_loss_4``, ``_8`` and ``_12``.
   * - FR-3
     - H meant highest seen for messages but next to send for heartbeats.
       With 1,000 to 1,004 lost and end of session at 1,005, an inclusive H
       declares 1,000 to 1,005 lost and the end-of-session beat is never sent.
     - serious
     - H is exclusive. A message n raises it to n + 1, a heartbeat or end of
       session s to s. Losses cover at most [E, H).
     - Protocol model case M3. ``unit_feed_core`` cases
       ``heartbeat_raises_highest`` and ``end_with_gap_pending``. Top-level
       ``feed_end_with_gap`` and ``feed_tail_gap_heartbeat``.
   * - FR-4
     - The request port holds TREADY low. The request timer started only when
       the frame was sent, so no retry was ever counted and the egress stayed
       at the gap.
     - medium
     - REQUEST_TIMEOUT runs from the decision to send. A request not started
       when its timeout ends is withdrawn and counts as a repeat.
     - ``unit_feed_recovery`` case ``port_stuck``. Top-level
       ``feed_request_port_stuck``.
   * - FR-5
     - A 1,518-byte frame of 182 messages is followed by a 70-byte frame.
       Its in-order message waits behind 182 egress beats, against a flat
       24-cycle goal.
     - medium
     - The 24-cycle goal holds when no earlier message is queued, plus one
       cycle per message queued ahead.
     - Top-level ``feed_latency_a``, ``feed_latency_ab`` and
       ``feed_latency_ba``, which measure the latency as the specification
       defines it.
   * - FR-6
     - At the proofs' FRAME_WORDS of 16, a rule that admits a frame only with
       room for a 1,522-byte frame never admits one, so the frame buffer
       proof would pass vacuously.
     - minor
     - The largest frame is FRAME_WORDS / 4 words below a full-size buffer,
       and a cover shows a frame admitted and read.
     - ``make formal``, proof ``feed/buffer`` and its cover.
   * - FR-7
     - Both lines lose more than a window. After the first forced loss with
       the bound n - WINDOW + 1, every later message lands exactly at the end
       of the window and forces one more loss of one number, about 10 cycles
       each, so the lines outrun the block, the frame buffers drop frames,
       end of session among them, and the feed never ends.
     - serious
     - The forced bound is n - WINDOW/2 + 1, which leaves room for half a
       window of new messages after a forced loss. The block then recovers
       at most WINDOW/2 - 1 numbers before the first message it holds.
       Checked in both protocol models, also at a window of 4.
     - Top-level ``feed_both_lost_over_window``. ``unit_feed_core`` case
       ``held_beyond_window`` and ``unit_feed_recovery`` case ``forced``.
   * - FR-8
     - To reach the clock, the arbiter was frozen in the cycle before a jump
       and in its commit cycle, with the bound of the waiting heads
       registered in the cycle before. A recovery message that reaches its
       head in the commit cycle is missing from that bound, and the jump
       passes it (found by the pipeline model).
     - serious
     - A message head at or above E that was not at its head in the cycle
       before the commit cancels the jump, and the loss is decided again.
     - Protocol model case P8. ``unit_feed_core`` cases ``head_at_commit``
       (recovery 1 swept across the search), ``takes_around_commit`` and
       ``jump_full_rate``.
   * - FR-9
     - With the fix of FR-8, any message that reaches its head in the commit
       cycle cancels the loss, even one beyond the gap. Both lines lose a
       message, recovery is off, and the lines' later messages arrive in step
       with the decisions, so the loss is put off until the window fills and
       the stall outlasts its bound (``feed_both_lost_no_recovery`` at seed
       7). A recovery copy of a number the window holds, arriving in every
       commit cycle, puts it off for good (found by the pipeline model's
       progress check).
     - medium
     - The arrived message holds the commit for one cycle instead, so that
       its number bounds the jump with the other waiting heads. Below the
       jump's end it shortens the gap, at or above it follows the gap. A
       frozen arbiter removes no head, so each input holds a commit at most
       once. Checked in the pipeline model before the RTL was changed.
     - Protocol model case P9. ``unit_feed_core`` cases
       ``line_beyond_gap_at_commit`` and ``copy_beyond_gap_at_commit`` at
       four phases, ``head_at_commit`` and ``write_during_search``. Top-level
       ``feed_both_lost_no_recovery`` and ``feed_both_lost_no_recovery_7``.
