Test plan
=========

gebze-nbbo is verified at its ports against a transaction-level reference
model written from the interface specification. The top-level testbench drives
the 16 venue ports, the time input, the control port and the egress TREADY
from a stimulus file, records every transfer, and hands the record to the
model's checker. Three units that are hard to reach from the ports (ingress,
sequencer and the RAM wrappers) have their own testbenches, every unit has a
bound checker with concurrent assertions, and the properties that simulation
reaches least easily are proved with SymbiYosys (see the Proofs section of the
README). Each feature below names the tests that exercise it and the cover
points that show that they reached it.

Running the tests
-----------------

Every test is a line of ``dv/tests.txt`` with its name, its build and its
case. ``make test`` runs all of them, and ``make test TESTS=name`` runs one. A
case name refers to the case generator of the reference model, ``-`` refers to
a directed test of the testbench, and ``unit:`` to a unit testbench. A case
marked unit in the tables below runs inside its unit test (``unit_ingress``,
``unit_sequencer`` or ``unit_ram``). A test that fails and stays in the suite
is listed in ``dv/known_failures.txt`` with its reason.

Every run starts from a random initial state and waits for initialization
before the first stimulus event, so cycle 0 of a stimulus is the first cycle
after the last init op. Each run uses a fixed seed derived from its name.

How results are checked
-----------------------

A generated case is checked in one of two modes.

============ ===================================================================
Mode         Check
============ ===================================================================
exact        The model applies the stimulus in stamp order and predicts every
             egress beat bit for bit and the registers read at the end. You can
             use it only when every venue is conforming, egress is never held
             and no sweep publishes while live ops run, because the
             specification fixes the order only then.
rules        The checker reads the recorded transfers and checks the rules of
             the specification: contiguous sequence numbers, epochs, each
             venue's arrival order, stamp order among the venues named
             conforming, counters that add up, gap flags after every drop or
             sequence gap, change suppression, and that every beat is the
             consolidation of a row the op can have seen under one of the
             masks in force while it was in flight.
============ ===================================================================

A rules case can add checks of its own:

============== =================================================================
Check          Meaning
============== =================================================================
CONFORMING m   the venues in mask m are held to stamp order
EVERY m        every stored record of the venues in m changes its result, so an
               entry without a beat must be a counted drop
NODROP [m]     no venue in m drops a record
DROPS v n      venue v drops exactly n records
DROPSUM m a b  the venues in m drop between a and b records in total
FINAL          the last result of every symbol equals the consolidation of its
               final row
EXACT          the segment after the last reset is also compared bit for bit
LATENCY n      no live beat is later than n cycles
SWEEP c n      every symbol without live traffic shows a sweep beat within n
               cycles of the commit in cycle c
ISOLATION      the isolation figures, against the baseline run named in the case
SPAN v f l [n] venue v's entries accepted in cycles f to l are held to stamp
               order where the ports show that v conforms from each one's
               acceptance to its beat, and at least n of them (all without n)
               must be so
TOKENWAIT      each conforming token waits for no more other grants than the
               isolation bound, counting only grants that the ports show are
               not of older conforming tokens
THROUGHPUT n   all n updates are stored, and the last beat follows the last
               accept by at most twice the latency limit
============== =================================================================

The directed tests of the testbench (registers, resets and the first cycle
after reset) compute their expected values from the register tables of the
specification and from single-venue results, never from the design.

Measured results
----------------

Latency is counted, as the specification defines it, from the cycle a beat is
accepted on its venue port to the first cycle its beat is valid on the egress
port. The testbench matches each live beat to the oldest accepted record of its
venue with the same symbol and stamp. ``latency_isolated`` sends one record
every 100 cycles with TREADY high and checks the worst case against 24 cycles
(nbbo) or 36 cycles (montage).

Isolation is measured by two runs of the same conforming load, one with venue
0 offering a record in every cycle (``isolation_loaded``) and one without it
(``isolation_baseline``). Each conforming venue's worst latency in the loaded
run must stay within 48 cycles of its worst latency in the baseline run. Venue
0's share is the number of its beats divided by the cycles of the load window,
leaving out its first 200 cycles, and must be at least 0.59.

Sweep reach is measured from the commit that changes the mask to the last
sweep beat of a symbol that no live op touched after the commit, and must be
at most 66,000 cycles. ``sweep_target`` measures it after one commit, and
``sweep_restart_reach`` after a second commit that restarts a running sweep.

Throughput
~~~~~~~~~~

The update rate is the number of updates and clears applied to the quote
table, divided by the number of cycles from the cycle in which the first of
them enters the table to the cycle in which the last one does, both included.
Every cycle in that window that applies no update counts against the rate,
whether it carried a sweep op, was held by egress backpressure or found no
update waiting, so a window in which a sweep runs can reach at most 7/8.

The testbench reports the figure as ``update_rate``, to four decimals, on the
FIGURES line of every top-level test. It takes the applied update from the op
entering the quote table, as the quote table checker sees it (``op_valid`` and
the op kind), because a result that does not change is never published and so
cannot be counted at the egress port. A test that gives ``+UPDATE_RATE_MIN=1``
fails when the rate is below one update per cycle. The ``throughput_*`` tests
give it, and none of them writes a configuration, so no sweep runs during them
and egress TREADY stays high throughout. Their results are in the README.

The rules checker also notes 200,000 updates divided by the cycles from the
first accept on a venue port to the last egress beat. That window also holds
the latency of the last update, so it gives 200,000 / 200,020 = 0.9999 in the
nbbo build and 200,000 / 200,033 = 0.9998 in the montage build with no cycle
lost. The ``ingress_rate`` figure counts beats accepted on the venue ports,
which are ready in every cycle after initialization. It shows that the
stimulus offered one update per cycle and says nothing about the table.

When a window holds cycles that apply no update, the testbench prints the
first 20 runs of them, each with its cause and with ``venue_tready`` and the
egress handshake of its first cycle, and adds a count per cause to the FIGURES
line. Cycles after the last applied update are not counted.

====== ========================================================================
Cause  Meaning
====== ========================================================================
sweep  a sweep op entered the table in that cycle
closed a ``venue_tready`` bit was low
held   egress was held within the last 8 cycles, or has not run empty since
       it was held
idle   no update had been accepted long enough ago to reach the table
lost   an update had been waiting long enough and none of the causes above
       applies
====== ========================================================================

A lost cycle in steady state is a design fault. The testbench counts rejected
and dropped records as waiting, so the split between idle and lost is exact
only in runs where every record is stored, as in the throughput tests.

Work conservation
~~~~~~~~~~~~~~~~~

The work conservation tests are judged at the ports alone. Every update they
send changes the result of its symbol, so every stored update leaves as exactly
one beat. Egress TREADY stays high and no sweep runs. The testbench counts the
cycles in which no beat left while an update accepted at least the
acceptance-to-egress latency earlier had not yet left. That update was stored
and not yet granted in the slot whose op would have reached egress in that
cycle, so the slot was left idle, and a single such cycle fails the test. You
give the latency of the Latency and throughput section of the specification as
``+WORK_LATENCY=n``. A cycle is judged only when TREADY has been high for that
latency and egress has run empty since TREADY last rose, because until then
the issue stage can be waiting for egress credits. A sweep beat fails the
measurement, because a suppressed sweep op also leaves an idle egress cycle.

The FIGURES line gives ``work_idle``, the judged cycles without a beat while
an update waited (which must be zero), and ``work_busy``, the judged cycles
with a beat while an update waited.

``+UPDATE_RATE_IDEAL`` holds ``update_rate`` to the rate of a block that
applies one update in every cycle in which one waits, computed from the
acceptance cycles of the updates that left. The FIGURES line gives it as
``update_rate_ideal``. Both windows are shifted by the same pipeline delay, so
a work-conserving block reaches the ideal rate exactly, also when records are
dropped. The figure holds only where every stored update publishes. The tests
and their loads:

================================= ==============================================
Test                              Load
================================= ==============================================
``work_one_venue``                Venue 4 sends 25 updates on consecutive cycles,
                                  far past its credit. They must leave on 25
                                  consecutive cycles, each after exactly the
                                  acceptance-to-egress latency.
``work_one_venue_lengths``        Bursts of 25 to 40 updates, one venue at a time
                                  and 400 cycles apart, each with the same
                                  latency limit.
``work_eight_bursts``             Venues 0 to 7 each send 10 updates on
                                  consecutive cycles every 100 cycles, at random
                                  phases, 0.8 updates per cycle in all. No record
                                  may be dropped.
``work_random_0_9``               Bernoulli arrivals on all 16 venues, 0.909
                                  updates per cycle for 8,000 cycles. No record
                                  may be dropped.
``work_random_1_09``              The same at 1.094 updates per cycle. The pools
                                  fill and venues drop, and one update must be
                                  applied in every cycle while any waits.
``isolation_switching_<seed>``    Each venue switches at random (0.1% a cycle)
                                  between silence, traffic within its credit,
                                  bursts of three cycles in thirteen and a flood.
``isolation_shared_held_<seed>``  Three venues at 0.5 updates per cycle and the
                                  rest at 0.05 on up to 40 shared symbols, with
                                  egress TREADY held low in phases of up to 2,500
                                  cycles. Some results are suppressed there, so
                                  the test checks isolation and the rules and
                                  reports its figures without judging idle
                                  cycles or the rate.
================================= ==============================================

The isolation tests rely on the sequencer checker, whose ``a_isolation``
assertion runs in every top-level simulation, and on the rules checker, which
settles every unpublished update of ``isolation_switching`` as a counted drop.

Every top-level simulation also binds a work conservation checker to the
grant stage, and the sequencer unit testbench instantiates the same checker.
It counts each venue's stored
entries from the records that the ingress lanes store, which leaves out
rejected records, heartbeats and drops, and from the venue's grants. It
asserts that no live slot is idle while an entry accepted at least the
grant-stage latency of the Grant order section earlier is stored and not yet
granted. A venue's entries are granted in arrival order, so such an entry
exists exactly when the venue stores more entries than it stored within that
latency. The checker judges such a slot only when the time input has risen in
every cycle after the acceptance of the oldest entry stored and not yet
granted, because the specification takes the slot out of the guarantee
otherwise. The top-level testbench holds the time input through reset and
initialization and raises it from the second cycle after, so in every
top-level test but ``work_time_still`` each idle live slot in which such an
entry waits is judged. At the
end of each run the checker prints its idle live slots, and gives those left
idle while such an entry waited as ``overdue_idle_slots`` and those of them it
did not judge as ``unjudged_idle_slots`` on a FIGURES line. The unit
testbench, whose time input rises in every cycle, feeds the checker from
its own ingress model, checks the same rule against that model, and prints
the count after each of its tests. Its test ``flood_key`` lands pool entries
by hand, at cycles that the ingress would not give them, so there the idle
live slots are counted but not judged.

Features and tests
------------------

Each table names the section of the interface specification, the tests that
exercise the feature, and the cover points of the bound cover checker that
show it was reached. Tests ending in ``_montage`` are the same case on the
montage build.

Venue ports and validation
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Feature (section)
     - Tests
     - Cover points
   * - Ports closed during reset and initialization, open after it (Venue
       port behaviour)
     - ``first_cycle_venue``, ``first_cycle_venue_montage``,
       ``reset_traffic``
     - ``cp_first_cycle_venue``
   * - Symbol range (Validation)
     - ``symbol_out_of_range``, ``ingress_checks``,
       ``ingress_checks_montage``, ``counters_rejects_drops``
     - ``cp_reject_symbol_range``
   * - Own-quote cross (Validation)
     - ``own_quote_cross``, ``ingress_checks``, ``ingress_checks_montage``
     - ``cp_reject_own_cross``
   * - Sequence behind, duplicates and wrap (Validation)
     - ``sequence_duplicate_behind``, ``ingress_checks``,
       ``ingress_checks_montage``
     - ``cp_reject_sequence_behind``
   * - Sequence ahead and its gap marker (Gap marker)
     - ``sequence_gap_ahead``, ``ingress_checks``, ``ingress_checks_montage``
     - ``cp_gap_after_sequence_gap``
   * - Heartbeats with other fields or the clear flag set (Validation)
     - ``heartbeats``, ``ingress_checks``, ``ingress_checks_montage``,
       ``stale_lockout``
     - ``cp_heartbeat``
   * - RESYNC, a heartbeat while the request waits, and a rejected record
       that takes the request (Validation)
     - ``resync_restart``, ``stale_lockout``, ``ingress_checks``,
       ``ingress_checks_montage``, unit ``resync``
     - ``cp_resync``
   * - Clears (Venue record)
     - ``clears``, ``winner_clears``, ``winner_clears_montage``
     -

Overflow and drops
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Feature (section)
     - Tests
     - Cover points
   * - Reserved entries, then the spill register and the pool (Overflow)
     - ``pool_drain_steps``, ``spill_contention``, each on both builds,
       unit ``spill_waits_newer_arrives``, ``one_entry_list``,
       ``last_refill_meets_arrival`` and ``spill_contention``
     - ``cp_spill_wait``, ``cp_link_bypass``
   * - A spill register moved straight to the reserved entries, and a
       refill landing one cycle early, at a venue's arrival gaps (Overflow)
     - ``pool_drain_steps``, ``pool_drain_steps_montage``, unit
       ``pool_drain_gaps``
     - ``cp_spill_move``, ``cp_forward_land``
   * - Round-robin pool write slots, a spill waiting at most NUM_VENUES
       cycles (Overflow)
     - ``spill_round_robin``, ``spill_round_robin_montage``
     - ``cp_spill_wait``
   * - POOL_LIMIT (Overflow)
     - ``pool_limit_reached``, ``pool_drain_steps``, ``pool_limit_lowered``,
       each of the last two on both builds, unit ``pool_limit``
     - ``cp_pool_at_limit``
   * - POOL_LIMIT lowered below a venue's use (Overflow)
     - ``pool_limit_lowered``, ``pool_limit_lowered_montage``
     -
   * - Pool full (Overflow)
     - ``pool_full``, ``pool_fill_running``, ``pool_full_release``, each of
       the last two on both builds, unit ``full_pool`` and
       ``collision_full_pool``
     - ``cp_pool_full``, ``cp_free_list_empty_handover``
   * - Drops and the gap marker after a drop (Overflow, Gap marker)
     - ``drop_gap_marker``, ``counters_rejects_drops``,
       ``spill_contention``, ``pool_drain_steps``, each of the last two on
       both builds
     - ``cp_drop``, ``cp_gap_after_drop``

Ordering and fairness
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Feature (section)
     - Tests
     - Cover points
   * - Stamp order among conforming venues, equal stamps to the lower venue
       (Grant order)
     - ``random_within_shares``, ``equal_stamps``, ``reset_mid_traffic``,
       each on both builds, unit ``conforming``
     - ``cp_grant_credit_root``
   * - Credit and spare tokens, a venue out of credit, a CREDIT_MAX of zero
       (Slots and credits, Grant order)
     - ``spare_slot_service``, ``spare_slot_service_montage``,
       ``share_zero_flood``, ``random_above_shares``
     - ``cp_grant_spare_root``, ``cp_out_of_credit_spare``
   * - Backlogged keys (Tokens and keys)
     - ``pool_flood_pairs``, ``pool_flood_pairs_montage``, unit
       ``flood_key``, ``last_refilled_held`` and
       ``last_refilled_back_to_back``
     - ``cp_lone_head_pass``
   * - The spare root held while its venue has an on-time credit token in
       the credit tree (Tokens and keys)
     - ``random_above_shares``, ``two_floods``, ``spare_return_mixed``, unit
       ``spare_after_conforming``
     - ``cp_spare_root_hold``
   * - A lone head passing a sibling that still has tokens climbing, when
       the sibling's floor is later than the head's key, or when a right
       head's key equals an open left floor (Grant order)
     - ``random_above_shares``, ``random_within_shares``, ``two_floods``,
       ``work_random_0_9``, unit ``lone_head_floor``
     - ``cp_lone_head_floor_pass``, ``cp_lone_head_open_floor_pass``
   * - Work conservation at the grant stage: one venue alone far past its
       credit, eight venues bursting above their shares, and a lone token
       sent into a gap of another venue's stream (Grant order)
     - unit ``one_venue_burst``, ``eight_bursts`` and ``lone_head_floor``,
       and the work conservation checker in every simulation
     -
   * - Isolation and work conservation (Grant order)
     - ``isolation_loaded``, ``isolation_baseline``,
       ``isolation_during_sweep``, ``two_floods``, each on both builds, unit
       ``isolation``
     - ``cp_lone_head_pass``
   * - Work conservation with one venue far past its credit, bursts above
       the shares and random load below and above one update per cycle (Grant
       order, Latency and throughput)
     - ``work_one_venue``, ``work_one_venue_lengths``,
       ``work_eight_bursts``, ``work_random_0_9``, ``work_random_1_09``, each
       on both builds
     - ``cp_out_of_credit_spare``, ``cp_grant_spare_root``
   * - Isolation while venues switch between silence, traffic within credit,
       bursts and floods, and under heavy load on shared symbols with held
       egress (Grant order)
     - ``isolation_switching_<seed>``, ``isolation_shared_held_<seed>``, at
       seeds 1 to 3, each on both builds
     - ``cp_lone_head_pass``, ``cp_drop``, ``cp_egress_credit_stop``
   * - A lone left head beside an open right floor that it follows by one,
       and a lone head beside the floor of a leaf that has just released a
       held candidate with no releasable entry behind it (Grant order,
       Latency and throughput)
     - unit ``open_right_floor`` and ``held_right_floor``, and
       ``work_tie_burst_lone_head`` and ``isolation_switching`` at seed 217,
       each on both builds
     -
   * - A lone on-time credit token beside the floor of a leaf that has
       released its last credit token with entries behind it and then sends
       the next one to the spare tree, while the spare root holds that
       venue's spare token, on either side of the root, and beside a leaf
       whose next releasable entry is stamped well after the one it releases
       (Grant order, Latency and throughput)
     - unit ``stale_right_floor``, and ``work_stale_credit_floor``,
       ``work_stale_credit_floor_left`` and ``work_credit_gap_burst``, each
       on both builds
     -
   * - Sweeps under full live load, commits of SHARE and CREDIT_MAX in
       mid-run, refused commits, HALT, egress held in phases, venues
       switching between silence, bursts and floods into the pool, POOL_LIMIT
       changes, a reset with the pool full and shared symbols, all mixed
       (Ordering and fairness, Overflow, Registers)
     - ``soak_sweep_live_commits``, ``soak_held_floods_pool_reset``,
       ``soak_commits_halts_switching``, ``soak_own_symbols_token_wait``,
       ``soak_reserved_edge_bursts``, each on both builds
     -
   * - The edges of the conforming definition: a venue with refilled entries
       waiting, entries released after their venue started to spill, credit
       bursts of CREDIT_MAX, venues moving in and out of their shares, and a
       venue that leaves its backlog with late credit tokens still in the
       credit tree (Grant order)
     - ``refill_fresh_order``, ``spill_after_accept_order``,
       ``credit_burst_isolation``, ``spare_return_isolation``,
       ``spare_return_pair``, ``spare_return_mixed``, each on both builds,
       unit ``conforming_again``
     -
   * - Stamp order among every venue within the arrival rule of the Grant
       order section, while venue 1 (CREDIT_MAX 1, one record every 2, 4, 6
       or 8 cycles at the matching share) waits behind 0 to 16 older credit
       tokens from each of two or four venues, and its balance keeps what it
       earns above CREDIT_MAX while its leaf FIFO is full (Slots and credits,
       Tokens and keys, Grant order)
     - ``held_leaf_credit_kept``, ``held_leaf_order_2``,
       ``held_leaf_order_4``, ``held_leaf_order_6``, ``held_leaf_order_8``,
       each on both builds
     -
   * - Stamp order and work conservation among random venues within the
       arrival rule (CREDIT_MAX 1 to 3, bursts near their share period)
       behind runs of older entries that fill the tree, and CREDIT_MAX
       commits that lower one venue's cap and raise another's while their
       entries wait (Slots and credits, Grant order)
     - ``credit_held_random_<seed>``, ``credit_max_commit_<seed>``, at seeds
       1 to 3, each on both builds
     -
   * - Stamp order across forward jumps of the time input past 2^15, 2^31
       and 2^47 ns (Grant order)
     - ``time_jumps``, ``time_jumps_montage``
     -
   * - A time input standing still for 199 cycles and for 5, while a higher
       venue's lone head waits for a lower venue's later update of the same
       stamp: every update is published once in its venue's order, and the
       idle live slots are left unjudged by the work conservation checker
       (Grant order)
     - ``work_time_still``, ``work_time_still_montage``
     -
   * - Sweep slots and the credit earned in them (Slots and credits)
     - ``isolation_during_sweep``, unit ``sweep_credit`` and
       ``sweep_backpressure``
     - ``cp_sweep_slot``

Consolidation
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Feature (section)
     - Tests
     - Cover points
   * - Best bid and ask from every venue (Selection function)
     - ``every_venue_wins``, ``every_venue_wins_montage``, ``equal_stamps``
     - ``cp_bid_winner[0..15]``, ``cp_ask_winner[0..15]``
   * - Tie rules decided at the root of the tree (Selection function)
     - ``tie_at_root_size_time``, ``tie_at_root_time``,
       ``tie_rank_size_time``, ``tie_rank_time``
     - ``cp_tie_size``, ``cp_tie_time``, ``cp_tie_rank``,
       ``cp_full_tie_rank``
   * - Locked and crossed markets (Selection function)
     - ``locked_crossed``, ``locked_crossed_montage``
     - ``cp_locked``, ``cp_crossed``
   * - One side empty (Selection function, Montage function)
     - ``montage_one_side_empty``, ``montage_one_side_empty_montage``
     - ``cp_side_empty``
   * - The winner clears its quote, or zeroes one side or both
     - ``winner_clears``, ``winner_zero_sizes``, each on both builds
     - ``cp_winner_clears``
   * - Price zero, the largest prices and sizes, and a montage level summing
       16 of the largest sizes (Venue record, Montage function)
     - ``extreme_fields``, ``extreme_fields_montage``
     -
   * - Levels, sums and masks (Montage function)
     - ``montage_equal_prices``, ``montage_more_than_five``,
       ``montage_fewer_than_five``, ``montage_halted_same_price``, each on
       both builds
     -

Quote table
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Feature (section)
     - Tests
     - Cover points
   * - All venues on one symbol in consecutive cycles (Requests that meet)
     - ``all_venues_one_symbol``, ``all_venues_one_symbol_montage``,
       ``throughput_one_symbol_200k``
     - ``cp_all_venues_one_symbol``
   * - Ops on one symbol within a few cycles (Requests that meet)
     - ``same_symbol_alignments``, ``same_symbol_far``,
       ``undo_within_pipeline``, ``replace_own_quote``, each on both builds
     - ``cp_forward[k]``
   * - An init, a sweep and a live op on one symbol
     - none at the top level (see Points not reached)
     - ``cp_init_sweep_live_window``

Egress
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Feature (section)
     - Tests
     - Cover points
   * - Change suppression and the gap flag (Publishing)
     - ``replace_own_quote``, ``undo_within_pipeline``,
       ``sequence_gap_ahead``
     -
   * - Egress FIFO bypass with TREADY high (Publishing)
     - ``single_update``, ``latency_isolated``, each on both builds
     - ``cp_fifo_bypass``
   * - Held egress, the egress credit and a flood (Publishing)
     - ``egress_credit_stop``, ``egress_patterns``, ``egress_drain_phases``,
       ``flood_backpressure``, ``first_cycle_egress``, each on both builds
     - ``cp_egress_credit_stop``, ``cp_egress_full_flood``
   * - OUT_SEQ read while beats wait (Requests that meet)
     - ``out_seq_held``, ``out_seq_held_montage``
     -
   * - Latency (Latency and throughput)
     - ``latency_isolated``, ``latency_isolated_montage``
     -

Initialization, sweeps and commits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Feature (section)
     - Tests
     - Cover points
   * - Reset with traffic in flight (Reset and initialization)
     - ``reset_traffic``, ``reset_mid_traffic``, each on both builds
     - ``cp_reset_mid_traffic``
   * - Reset during initialization, which starts the init ops over (Reset
       and initialization)
     - ``reset_during_init``, ``reset_during_init_montage``
     -
   * - An access on each port in the first cycle after reset (Reset and
       initialization)
     - ``first_cycle_venue``, ``first_cycle_egress``,
       ``first_cycle_axil_write``, ``first_cycle_axil_read``, each on both
       builds
     - ``cp_first_cycle_venue``, ``cp_first_cycle_egress``,
       ``cp_first_cycle_axil_write``, ``cp_first_cycle_axil_read``
   * - A commit or HALT write during initialization, which starts no sweep
       (Sweep)
     - ``commit_during_init``, ``first_cycle_axil_write``, each on both
       builds
     -
   * - Sweep reach and restart (Sweep)
     - ``sweep_target``, ``sweep_restart_reach``, each on both builds
     - ``cp_sweep_slot``
   * - A commit while the sweep and live ops touch one symbol (COMMIT)
     - ``commit_sweep_same_symbol``, ``commit_midway_live_symbol``, each on
       both builds
     - ``cp_commit_sweep_live_symbol``
   * - A second commit during a sweep (COMMIT)
     - ``second_commit_during_sweep``, ``sweep_restart_reach``,
       ``epoch_mask_tie_commits``, each on both builds
     - ``cp_second_commit_sweep``
   * - Refused commit (COMMIT)
     - ``refused_commit``, ``commit``, ``commit_montage``
     - ``cp_refused_commit``
   * - COMMIT_PENDING (COMMIT)
     - ``commit_pending_clears``, ``commit_pending_held``,
       ``commit_pending_held_montage``
     - ``cp_commit_pending_held``
   * - Halt and staleness during a sweep (Effective mask, Staleness)
     - ``halt_stale_during_sweep``, ``halt_stale_during_sweep_montage``,
       ``stale_lockout``, ``stale_long_age``
     - ``cp_halt_during_sweep``, ``cp_stale_during_sweep``
   * - Every venue fresh after initialization, liveness refreshed by
       dropped records and not by rejected ones (Validation, Staleness)
     - ``stale_refresh_by_drop``, ``stale_refresh_by_drop_montage``,
       ``stale_lockout``
     -

Control port and registers
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Feature (section)
     - Tests
     - Cover points
   * - Reset values (Registers)
     - ``reg_reset``, ``reg_reset_montage``
     - ``cp_reg_read[r]``
   * - Access types and address bits [1:0] (Control port)
     - ``reg_access``, ``reg_access_montage``
     - ``cp_reg_write[r]``, ``cp_reg_read[r]``
   * - SLVERR (Control port)
     - ``reg_slverr``
     -
   * - WSTRB on read-write and action registers (Control port)
     - ``reg_wstrb``, ``ingress_checks``, ``ingress_checks_montage``
     -
   * - Write before read, late write data and slow response ready (Control
       port)
     - ``axil_handshake``
     -
   * - Counters, the capture register and COUNTER_CLEAR (Counters)
     - ``counters_rejects_drops``, ``counter_clear``, ``reg_wstrb``
     -
   * - MAX_DEPTH after COUNTER_CLEAR while entries wait (Counters, Requests
       that meet)
     - ``max_depth_after_clear``, ``max_depth_after_clear_montage``
     -

Random runs
~~~~~~~~~~~

``random_within_shares``, ``random_above_shares`` and ``flood_backpressure``
mix updates and clears from every venue. ``random_everything`` adds every
reject reason, sequence gaps, heartbeats, a numbering restart taken up by
RESYNC, a flooding venue, random egress backpressure, HALT writes, commits of
random masks, tie rules, ranks and shares (two of them overlapping, and one
refused), and a venue that turns stale. All of them run on both builds.

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Corner case
     - Tests and what they exercise
   * - All 16 venues updating one symbol on consecutive cycles
     - ``all_venues_one_symbol`` sends the 16 venues on 16 consecutive
       cycles, then in the reverse order, then clears them.
       ``equal_stamps`` sends three venues to one symbol in one cycle, and
       all 16 venues in one cycle, each to its own symbol.
   * - A mask commit while the sweep and live updates touch one symbol
     - ``commit_sweep_same_symbol`` runs live updates on the 64 symbols that
       the sweep reaches first, at one per cycle, from 300 cycles before the
       commit to 1,500 after. ``commit_midway_live_symbol`` commits again 100
       cycles into a running sweep, and sends a live update every other cycle
       to the symbol that the sweep op reaches next.
   * - The winning venue clearing its quote
     - ``winner_clears`` clears the best bid and ask in turn, and
       ``winner_zero_sizes`` zeroes the winner's sizes instead.
       ``tie_at_root_size_time`` clears the winners of its size, time and
       rank ties, and ``tie_at_root_time`` those of its time and rank ties.
   * - Full ties resolved by rank
     - ``tie_at_root_size_time`` puts venues 0 and 15 in one cycle with equal
       prices and sizes, and ranks 15 first, so the rank and not the venue
       number decides at the root. Venues 7 and 8 with equal ranks fall back
       to venue 7.
   * - Egress backpressure during a flood
     - ``flood_backpressure`` offers a record on about half of the venue
       ports in every cycle with TREADY high 30% of the time.
       ``egress_credit_stop`` holds TREADY low until issue stops, then frees
       one beat at a time, and ``egress_patterns`` toggles TREADY in fixed
       patterns under full load.

Points not reached
------------------

``cp_init_sweep_live_window`` needs an init op, a sweep op and a live op on one
symbol within the lock window. Init ops run in symbol order before any sweep
can start, and the first sweep begins at symbol 0, so the sweep op of a symbol
comes at least NUM_SYMBOLS cycles after its init op. The point can be
reached only where NUM_SYMBOLS is no larger than the lock window, and no
top-level test runs at such a size.

No test checks the exact cycle in which COUNTER_CLEAR meets a counter event,
or a GAP write meets a new gap, because the cycle of a counter event is not
visible at the ports. The counters are checked for their totals after the
traffic has ended.
