Feed handler test plan
======================

The feed handler is verified at its ports against a reference model written
from the feed handler specification. The top-level testbench drives lines A
and B, the time input, the control port and both TREADY inputs from a
stimulus file. It answers the request frames on the recovery input as the
venue's retransmission server would, records every transfer and hands the
record to the model's checker. The receiver, frame buffer, packet splitter,
ordering core (arbiter and window), recovery unit, egress unit and control
unit have their own testbenches, every unit has a bound checker with
concurrent assertions, and the bound cover checker
(dv/checkers/gz_feed_cover_chk.sv) records the cases that the top-level tests
reach. Each feature below names the tests that exercise it and the cover
points that show that they reached it.

Running the tests
-----------------

Every test is a line of ``dv/feed/tests.txt`` with its name, the build
``feed`` and its case. ``make feed-test`` runs all of them in the simulator,
``make feed-test TESTS=name`` runs one, and ``make test`` runs them with the
consolidator's tests. A case name refers to a generator of the reference
model, which writes the stimulus and the expected outcome from the test's
seed, and ``unit:`` refers to a unit testbench. A case marked unit in the
tables below runs inside a unit test (``unit_feed_rx``, ``unit_feed_buffer``,
``unit_feed_split``, ``unit_feed_core``, ``unit_feed_recovery``,
``unit_feed_egress`` or ``unit_feed_csr``), and the unit is named where two
of them use the same case name. A test that fails and stays in the suite is
listed in ``dv/feed/known_failures.txt`` with its reason.

Every run starts from a random initial state. The testbench holds reset for
eight cycles and sends a frame on every input in the first cycle after it,
which the inputs must discard. It then writes the case's registers, enables
the feed and runs the case's control-port script beside the traffic. A script
step reads or writes a register and checks its value and response, waits for
a number of cycles or for a register value, waits for a request frame on the
request port, checks ``irq``, reads every counter, or resets the block in the
middle of the traffic with a write and a read offered through the reset.

The server answers each request frame once it has taken the frame's last
beat. It answers the whole range (prompt), the first part of it (partial),
only its last part (tail), after a delay (late), once the egress has passed
the range (after loss), never, or with every number from the first one
wanted to the end of the session (replay). It can send each answer frame
after an impaired copy of itself, and the copies take in turn a TUSER error
on the last beat, a TKEEP error, an EtherType other than IPv4, IPv4 version
6, a wrong header checksum, the more-fragments flag, another destination
address and port, a UDP length off by two, a wrong UDP checksum, a payload
shorter than the packet header and another session. A case can also hold an
answer back until a given cycle, so that it starts in the same cycle as a
line's frame, and can send frames on any input a set number of cycles after
a given request frame started. The block's decisions are seen only at its
ports, so a case that needs two events in one cycle either starts frames of
the same length in one cycle or moves a frame by one cycle per seed across
the decision.

How results are checked
-----------------------

The generator sends the venue's messages in packets and frames on the lines
it names, with the losses, skews and impairments of the case, and the model
works out for every number whether it must be delivered, must be declared
lost or may go either way. The checker then reads the recorded transfers and
checks that:

* the egress sequence is contiguous from one of the possible start numbers to
  one of the possible end numbers, and every number below the end number sent
  that the model requires is delivered or declared lost,
* every message beat carries the bytes of that number, zero bytes after them,
  a TKEEP of its length, a source that offered the number and the receive
  time of a frame that carried it,
* gap and end-of-session beats carry no data, no source, a count in range and
  a time of their own cycle,
* the server's answers match the model's answers to the requests seen, and no
  request asks for more than MAX_REQUEST numbers or is sent with recovery off,
* every counter agrees with the trace (FRAMES equals ACCEPTED plus the drops,
  DELIVERED, LOST, REQUESTS, MESSAGES and RECOVERED equal their beats, and
  each drop counter of the recovery input equals the impaired copies and the
  case's own frames of that verdict), LAST_GOOD_TIME is the receive time of
  the last good frame, and the read-write registers hold their last write,
* INTERRUPT_STATUS and STATUS agree with the gap and end-of-session beats,
* where a case writes the timer registers during a stall, the first gap beat
  follows the write of AB_WAIT by at least the REQUEST_TIMEOUT periods
  written, and by at most those periods plus the decision, late-start, drain
  and hold cycles of the stall bound and 8 cycles for the egress.

The model knows the cycle in which each frame ends, but not the cycle in which
its packet reaches the arbiter, so it gives every result that an order it
cannot tell allows. The first events of lines A and B are both possible
starts when their frames end within 40 cycles of each other. The end number
is the first end of session's s, or H before it where H is higher. For H, an
earlier packet of the end's own line always counts. A packet of the other
line counts when its frame ends, plus one cycle for each of its beats, at
least 40 cycles before the end's frame ends. It does not count when its frame
ends at least 40 cycles after the end's frame has been read in the same way.
Between these, or at any time while the egress can be held, it may count or
not. Once the end-of-session beat is seen, the numbers at or above it are not
judged.

The checker also reports the worst and mean latency of the first message of
each frame, from the frame's last beat to its egress beat, less one cycle for
every beat that left ahead of it, against the goal of 24 cycles. The
``feed_latency_*`` tests fail above the goal. ``feed_throughput`` sends
200,000 messages on both lines at one beat per cycle and checks that no frame
is dropped and every message leaves once and in order, and
``feed_backlog_drain`` checks that a held backlog leaves at one beat per cycle
once the egress is released. The same-cycle rules of INTERRUPT_STATUS and of
COUNTER_CLEAR are swept by ``feed_w1c_race_*``, ``feed_w1c_line_race_*`` and
``feed_clear_race_*``, whose seeds move the write across the event.

The unit testbenches compute their expected values from a model of their own
unit written from the specification, and compare every output cycle by cycle.

Coverage
--------

``make feed-coverage`` runs every test of ``dv/feed/tests.txt`` under
Verilator and reports the line and branch coverage of the feed handler's RTL
together with the hits of the cover points below. ``make coverage`` does the
same for both blocks in one run, each against its own target. The report is
``build/feed/cov/feed-coverage/coverage.txt`` (``build/vl/cov/feed-coverage``
under ``make coverage``). The target fails below 90% of lines or branches, and
on any cover point that no passed test hits unless
``dv/feed/coverage_waivers.txt`` gives its reason. The RAM wrapper, the
register-file models, the counter and the control-port slave are shared with
the consolidator and are counted in its report, not in this one. Only the
top-level tests see the cover checker, because it is bound to
``gz_feed_top``.

Features and tests
------------------

Each table names the section of the specification, the tests that exercise
the feature, and the cover points of the bound cover checker that show it was
reached. A cover point written ``cp_verdict_a[v]`` stands for one bin for
each verdict of Frame checks and for NO_ROOM (``cp_verdict_a[MAC_ERROR]``,
``cp_verdict_b[NO_ROOM]``), and ``cp_taken[i]`` for one bin for each input
(``A``, ``B`` and ``RECOVERY``).

Frames and packets
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Feature (section)
     - Tests
     - Cover points
   * - Good frames with a VLAN tag, IPv4 options, padding and a zero UDP
       checksum (Frame checks)
     - ``feed_a_shapes``, random mixes, unit ``good_frames`` and
       ``back_to_back``
     - ``cp_verdict_a[GOOD]``, ``cp_verdict_b[GOOD]``,
       ``cp_verdict_recovery[GOOD]``
   * - Every verdict and the order of the checks (Frame checks)
     - ``feed_random_light_1``, ``feed_random_light_2``,
       ``feed_random_heavy_1``, ``feed_random_heavy_2``,
       ``feed_random_no_session_check``, ``feed_counters_light``,
       ``feed_counters_heavy``, ``feed_both_lost_impaired`` (every verdict
       on the recovery input), ``feed_disable_with_request`` (DISABLED on the
       recovery input), unit ``checks`` and ``random`` (receiver)
     - ``cp_verdict_a[v]``, ``cp_verdict_b[v]``,
       ``cp_verdict_recovery[v]``
   * - Buffer admission and NO_ROOM (Frame buffer)
     - ``feed_egress_stall``, ``feed_beyond_window_stalled``,
       ``feed_answer_burst_no_room``, unit ``room``,
       ``descriptor_exhaustion``, ``oversize`` and ``full_rate`` (frame
       buffer)
     - ``cp_verdict_a[NO_ROOM]``, ``cp_verdict_b[NO_ROOM]``,
       ``cp_verdict_recovery[NO_ROOM]``, ``cp_backpressure_no_room``
   * - Bad frames skipped in one step (Frame buffer)
     - random mixes, unit ``bad_frames`` and ``skip`` (frame buffer)
     -
   * - Messages of 6 to 64 bytes, one to 182 in a packet, frames of every
       size, heartbeats and end of session (Packets and messages)
     - ``feed_a_small``, ``feed_a_large``, ``feed_a_mixed``,
       ``feed_throughput``, unit ``alignment``, ``single_and_full``,
       ``heartbeats`` and ``rate``
     -
   * - Every message length from 6 to 64 bytes starting at each of the 8
       byte offsets of an input word, alone in a packet and among several
       messages, on line A, line B and the recovery input, in order and
       through the window, with TKEEP, TDATA, count and time of each beat
       exact (Packets and messages, Egress beats)
     - ``feed_message_alignment``, which sends a layout that places every
       length at every offset on line A alone, another on line B alone with
       a VLAN tag, and one layout twice while both lines lose the even and
       then the odd packets. The checker also requires each lost packet to
       be answered by one frame of its own range, so that the recovery
       input sees the same layout, and no number to be lost.
     -
   * - Malformed packets (Packets and messages)
     - random mixes, unit ``malformed``
     - ``cp_malformed``
   * - Whole-packet skip, and every packet skipped after the end of session
       (Packets and messages)
     - ``feed_ab_skew``, ``feed_ab_skew_b_first``, ``feed_end_then_restart``,
       random mixes (duplicate frames), unit ``skip`` and ``ended``
       (splitter)
     - ``cp_skipped``, ``cp_skip_after_end``

Ordering
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Feature (section)
     - Tests
     - Cover points
   * - Start from START_SEQ, from the first event of a line, and from both
       lines in one cycle (Start)
     - ``feed_start_seq_exact``, ``feed_start_seq_ahead``,
       ``feed_start_far_behind``, ``feed_ab_same_cycle``,
       ``feed_ab_skew_b_first``, ``feed_start_b_lower``,
       ``feed_recovery_before_start``, random mixes, unit
       ``start_from_line_kind_*``, ``start_both_lines_a_lower`` and
       ``start_both_lines_b_lower``
     - ``cp_start_from_start_seq``, ``cp_start_both_lines``,
       ``cp_start_b_lower``, ``cp_recovery_before_start``
   * - Messages taken from each input, lowest number first (Arbitration)
     - ``feed_ab_skew``, ``feed_a_loss_b_fill``, ``feed_both_lost_prompt``,
       ``feed_both_lost_partial``, unit ``lines_skewed`` and
       ``random_*`` (core)
     - ``cp_taken[i]``
   * - Duplicates below E', inside the window, of a message taken from
       another input in the same cycle, and at or past the end number
       (Arbitration)
     - ``feed_ab_same_cycle``, ``feed_ab_skew``, ``feed_ab_skew_b_first``,
       ``feed_answer_after_loss``, ``feed_line_and_answer``,
       ``feed_end_beside_message_7``, ``feed_end_beside_message_8``, random
       mixes, unit ``same_message_a_b``, ``line_and_recovery`` and
       ``late_answer``
     - ``cp_duplicate[i]``, ``cp_ab_same_message``,
       ``cp_ab_duplicate_same_cycle``, ``cp_line_recovery_same_message``,
       ``cp_duplicate_behind``, ``cp_duplicate_in_window``,
       ``cp_duplicate_past_end``
   * - In-order bypass of the reorder RAM (Arbitration)
     - ``feed_a_small``, ``feed_a_large``, ``feed_a_mixed``,
       ``feed_latency_a``, unit ``in_order_full_rate``
     - ``cp_in_order_bypass``
   * - Out-of-order messages written into the window and drained, a read of
       an entry in the cycle its write lands, and slots used again (Window
       and drain)
     - ``feed_a_loss_b_fill``, ``feed_ab_skew_b_first``,
       ``feed_both_lost_prompt``, unit ``read_from_landing_write`` and
       ``slot_reuse``
     - ``cp_take_into_window``
   * - Window full under egress backpressure, and a backlog drained at one
       beat per cycle (Window and drain, Latency and rate)
     - ``feed_backlog_drain``, ``feed_egress_stall``, ``feed_egress_random``,
       ``feed_beyond_window_stalled``, unit ``backlog_drain``
     - ``cp_window_full``, ``cp_backlog_drain``
   * - Gap beats, each loss bounded by the window, the heads and H, a gap
       shortened by a message taken while the loss is decided, a loss
       cancelled by a message head that arrives as it is carried out, and an
       empty loss (Window and drain)
     - ``feed_both_lost_never``, ``feed_both_lost_no_recovery``,
       ``feed_answer_at_loss_4``, ``feed_answer_at_loss_8``,
       ``feed_answer_at_loss_12``, ``feed_answer_held_past_loss``,
       ``feed_loss_shortened_9`` to ``feed_loss_shortened_13``, unit
       ``write_during_jump_*``, ``write_during_search_*``,
       ``head_at_commit_*``, ``takes_around_commit_*``, ``jump_full_rate``,
       ``loss_bounded_by_head`` and ``loss_with_head_at_expected``
     - ``cp_gap_beat``, ``cp_loss_shortened``, ``cp_loss_cancelled``,
       ``cp_empty_loss``
   * - A gap longer than 65,535 numbers sent as several beats (Window and
       drain)
     - ``feed_w1c_race_1`` to ``feed_w1c_race_15``, unit ``long_gap``
     - ``cp_gap_split``
   * - A message held beyond the window and the forced losses that move E
       until it fits (Arbitration, Gap recovery)
     - ``feed_both_lost_over_window``, ``feed_start_far_behind``,
       ``feed_beyond_window_stalled``, ``feed_forced_repeat``,
       ``feed_w1c_race_1`` to ``feed_w1c_race_15``, unit
       ``held_beyond_window``,
       ``plain_loss_bounded_by_held``, ``forced_with_egress_stalled`` and
       ``forced`` (recovery)
     - ``cp_held_beyond_window``, ``cp_held_egress_stalled``,
       ``cp_forced_loss``, ``cp_forced_repeat``

Gap recovery
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Feature (section)
     - Tests
     - Cover points
   * - Stalls filled by the other line (Gap recovery)
     - ``feed_a_loss_b_fill``, ``feed_fill_at_request_2`` to
       ``feed_fill_at_request_14``, unit ``ab_fill``
     - ``cp_gap_opened``, ``cp_gap_filled``
   * - Requests after AB_WAIT, answered fully, partly or never, and the next
       request decided at once (Gap recovery)
     - ``feed_both_lost_prompt``, ``feed_both_lost_partial``,
       ``feed_both_lost_never``, ``feed_start_far_behind``, unit ``prompt``,
       ``partial`` and ``chain`` (recovery)
     - ``cp_request_sent``, ``cp_taken[RECOVERY]``
   * - Repeats after REQUEST_TIMEOUT and the loss after RETRY_LIMIT repeats
       (Gap recovery)
     - ``feed_both_lost_never``, ``feed_answer_after_loss``,
       ``feed_answer_at_loss_4``, ``feed_answer_at_loss_8``,
       ``feed_answer_at_loss_12``, unit ``retries``
     - ``cp_request_repeat``, ``cp_loss_after_retries``
   * - A loss within the stall bound while new messages beyond the gap
       arrive shortly before every timeout (Stall bound)
     - ``feed_loss_progress_1``, ``feed_loss_progress_6``, whose seeds start
       each packet 134 or 54 cycles short of REQUEST_TIMEOUT after a request
       frame starts, and every top-level test through the bound checker's
       stall assertion
     - ``cp_loss_after_retries``
   * - A request port that holds TREADY low, so that requests are withdrawn
       (Gap recovery)
     - ``feed_request_port_stuck``, ``feed_reset_request_outstanding``, unit
       ``port_stuck``
     - ``cp_request_port_held``, ``cp_request_withdrawn``
   * - Loss without a request, with recovery off or RETRY_LIMIT zero (Gap
       recovery)
     - ``feed_both_lost_no_recovery``, ``feed_interrupts``, unit
       ``recovery_off`` and ``retry_zero``
     - ``cp_loss_without_request``
   * - Timer registers written during a stall, which take effect at the next
       comparison (Gap recovery)
     - ``feed_timer_write_in_stall_1`` to ``feed_timer_write_in_stall_6``,
       which stall with AB_WAIT at 20,000 ns and RETRY_LIMIT zero, and 200
       to 2,000 cycles into the stall write RETRY_LIMIT (the seed modulo 3),
       a REQUEST_TIMEOUT of 500 to 1,500 ns and then an AB_WAIT of 300 ns.
       The stall assertions of the bound checkers leave such a stall
       untimed, because the stall bound does not cover it.
     - ``cp_request_repeat``, ``cp_loss_after_retries``,
       ``cp_loss_without_request``
   * - RECOVERY_ENABLE written during a stall, a line filling a hole at the
       request timeout, both lines timing out during recovery, and egress
       backpressure at a loss (Gap recovery, Lines and interrupts, Requests
       that meet)
     - ``feed_recovery_toggle_in_stall_1`` to ``_4`` (odd seeds turn
       recovery on inside the stall, even seeds turn it off with a request
       outstanding), ``feed_fill_at_timeout_20`` to ``_23`` (the fill moved
       a cycle per seed across the first request's timeout),
       ``feed_line_down_in_recovery_1`` to ``_4`` and
       ``feed_egress_held_at_loss_1`` to ``_6`` (TREADY held for 1 to 700
       cycles around the loss decision or answer)
     -
   * - A heartbeat above H that opens a stall for the tail (Ordering)
     - ``feed_tail_gap_heartbeat``, unit ``heartbeat_raises_highest``
     - ``cp_heartbeat_above_highest``, ``cp_stall_after_heartbeat``
   * - Request frames, their template and checksum (Request frames)
     - every test that sends a request, whose frames the testbench's server
       parses, unit ``prompt`` (recovery)
     -

Egress, control and reset
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Feature (section)
     - Tests
     - Cover points
   * - Beat fields of messages, gaps and the end of session (Egress beats)
     - every top-level test
     - ``cp_end_of_session_beat``
   * - Egress backpressure with the egress FIFO full (Window and drain)
     - ``feed_egress_random``, ``feed_egress_stall``,
       ``feed_beyond_window_stalled``, ``feed_backlog_drain``, unit
       ``full_rate`` (egress)
     - ``cp_egress_full_backpressure``
   * - Latency and rate (Latency and rate)
     - ``feed_latency_a``, ``feed_latency_ab``, ``feed_latency_ba``,
       ``feed_latency_shapes_1`` (line A) and ``feed_latency_shapes_2``
       (line B) with VLAN tags, IPv4 options of up to 40 bytes, padding
       and no UDP checksum, ``feed_latency_back_to_back`` with one message
       a frame back to back on both lines, ``feed_throughput``,
       ``feed_backlog_drain``
     - ``cp_in_order_bypass``, ``cp_backlog_drain``
   * - Reset values, access types, WSTRB, address bits [1:0], SLVERR on
       unmapped and read-only addresses, and the capture register (Control
       port, Registers)
     - ``feed_registers``, every top-level test (register setup and the
       reads at the end), unit ``reset_values``, ``read_write``, ``errors``,
       ``capture``, ``status`` and ``write_first`` (a write and a read
       offered in one cycle)
     - ``cp_write_read_only``
   * - Writes refused while enabled, and MAX_REQUEST out of range after the
       strobes merge (Control port)
     - ``feed_registers``, ``feed_interrupts``, unit ``refusals``
     - ``cp_refused_write``, ``cp_refused_max_request``
   * - Counters and COUNTER_CLEAR (Counters)
     - every top-level test, ``feed_counters_clean``,
       ``feed_counters_light``, ``feed_counters_heavy``,
       ``feed_clear_race_24`` to ``feed_clear_race_27``, unit ``counters``,
       ``counters_with_traffic`` and ``same_cycle``
     - ``cp_clear_meets_event``
   * - Line timeouts, the interrupt sources, their mask and W1C (Lines and
       interrupts)
     - ``feed_interrupts``, ``feed_w1c_race_1`` to ``feed_w1c_race_15``,
       ``feed_w1c_line_race_26`` to ``feed_w1c_line_race_31``, every
       top-level test (GAP_LOST and END_OF_SESSION), unit ``lines``,
       ``interrupts`` and ``same_cycle``
     - ``cp_interrupt[LINE_A_DOWN]``, ``cp_interrupt[LINE_B_DOWN]``,
       ``cp_interrupt[GAP_LOST]``, ``cp_interrupt[END_OF_SESSION]``,
       ``cp_interrupt[REFUSED_WRITE]``, ``cp_w1c_meets_event``, ``cp_irq``
   * - Disable in traffic, with a request outstanding or the egress FIFO
       full, and enable again (Enable and disable)
     - ``feed_disable_with_request``, ``feed_disable_mid_request_frame``,
       ``feed_disable_mid_traffic``, ``feed_disable_egress_full``,
       ``feed_end_then_restart``,
       ``feed_registers``, unit ``disabled`` (receiver), ``disable`` (frame
       buffer, splitter and recovery), ``disable_mid_traffic`` and
       ``enable_after_disable`` (core)
     - ``cp_disable``, ``cp_enable_again``, ``cp_disable_with_request``,
       ``cp_disable_mid_request_frame``, ``cp_verdict_a[DISABLED]``,
       ``cp_verdict_b[DISABLED]``
   * - A frame in the first cycle after reset, and reset in the middle of a
       frame, with a request outstanding or the egress FIFO full (Reset)
     - every top-level test, ``feed_reset_mid_frame``,
       ``feed_reset_request_outstanding``, ``feed_reset_egress_full``, unit
       ``first_cycle_after_reset`` (receiver and core), ``reset_mid_frame``
       (receiver), ``reset_mid_traffic`` (frame buffer and core) and
       ``reset_mid`` (egress)
     - ``cp_first_cycle_frame``, ``cp_reset_mid_frame``
   * - Reset in the cycle a message, gap or end-of-session beat is formed
       or offered, with the egress ready and with it held, in the cycles of
       a loss decision and of a request frame, with the request port ready
       and with it held, and while the window holds messages (Reset)
     - ``feed_reset_at_message_*``, ``feed_reset_at_gap_*``,
       ``feed_reset_at_request_*`` and ``feed_reset_at_end_*``. Their seeds
       move the reset one cycle a step: seeds 0 to 31 reset for one cycle
       with the ports ready, 32 to 63 with a port held, and 64 to 127 do
       the same with a reset of two cycles. After the reset, ``irq`` must
       be low, and INTERRUPT_STATUS, EXPECTED, HIGHEST, WINDOW_PEAK and
       every counter must read zero and STATUS only ENABLED, before a new
       session starts that must be delivered whole with no stall. The
       checker prints what the egress and request ports offered in the
       cycle before each reset.
     -
   * - A control-port access in the first cycle after reset (Reset)
     - ``feed_reset_mid_frame``, ``feed_reset_request_outstanding``,
       ``feed_reset_egress_full``, unit ``reset_mid_traffic`` (control unit)
     - ``cp_first_cycle_axil_write``, ``cp_first_cycle_axil_read``

Random runs
~~~~~~~~~~~

``feed_random_light_1`` and ``feed_random_light_2`` impair 8% of the frames
on each line, ``feed_random_heavy_1`` and ``feed_random_heavy_2`` impair 30%,
and ``feed_random_no_session_check`` impairs 15% with session checking off.
``feed_counters_light`` and ``feed_counters_heavy`` run the light and heavy
mixes on other seeds and then clear the counters. Each impaired frame fails
one check of Frame checks, carries a malformed packet, is sent twice, or is
lost, or it is a good frame of another shape (VLAN tag, IPv4 options, no UDP
checksum). Line B starts up to 60 cycles after line A, and heartbeats are
sent now and then on both lines.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Case of the specification
     - Tests
     - Cover points
   * - The same message at the heads of A and B in one cycle
     - ``feed_ab_same_cycle``, unit ``same_message_a_b``
     - ``cp_ab_same_message``, ``cp_ab_duplicate_same_cycle``
   * - The same message at a line and the recovery input
     - ``feed_line_and_answer``, whose server holds its answer until the
       line's late copy of the same packet starts, unit
       ``line_and_recovery``
     - ``cp_line_recovery_same_message``, ``cp_duplicate[RECOVERY]``
   * - A line fills a hole in the cycle its request is decided
     - ``feed_fill_at_request_4`` to ``feed_fill_at_request_12``, whose
       seeds place line B's copy of the lost packet 2 cycles apart around
       AB_WAIT after line A's next frame, unit ``fill_at_decision``
     - ``cp_fill_at_request``
   * - A message taken while a loss is decided or carried out
     - ``feed_loss_shortened_9`` to ``feed_loss_shortened_13``, whose seeds
       place the late answer of the range's second half 1 cycle apart,
       ``feed_answer_at_loss_4``, ``feed_answer_at_loss_8``,
       ``feed_answer_at_loss_12``, unit ``write_during_jump_*``,
       ``write_during_search_*``, ``head_at_commit_*`` and
       ``takes_around_commit_*``
     - ``cp_loss_shortened``, ``cp_loss_cancelled``, ``cp_empty_loss``
   * - An answer after its range was declared lost
     - ``feed_answer_after_loss``, ``feed_answer_held_past_loss``, unit
       ``late_answer``
     - ``cp_answer_after_loss``
   * - A message held beyond the window, egress stalled
     - ``feed_beyond_window_stalled``, unit ``forced_with_egress_stalled``
     - ``cp_held_egress_stalled``, ``cp_forced_loss``
   * - Heartbeat above H
     - ``feed_tail_gap_heartbeat``, unit ``heartbeat_raises_highest``
     - ``cp_heartbeat_above_highest``, ``cp_stall_after_heartbeat``
   * - End of session while a gap is pending
     - ``feed_end_with_gap``, unit ``end_with_gap_pending``
     - ``cp_end_with_gap``
   * - End of session s on a line and a message numbered s or higher at
       another head in one cycle
     - ``feed_end_beside_message_7`` and ``feed_end_beside_message_8``,
       whose seeds start line B's frame 1 cycle before and in the cycle of
       line A's, both of the same length
     - ``cp_duplicate_past_end``
   * - End of session s after a message numbered s or higher was taken
     - ``feed_end_beside_message_5``, whose seed starts line B's frame with
       the message s 3 cycles before line A's end of session,
       ``feed_end_after_taken_recovered`` and ``feed_end_after_taken_lost``,
       in which line A runs on to 299 past a hole that both lines lost and
       line B then ends the session at 250, so that the hole is recovered or
       declared lost before the end-of-session beat for 300, unit
       ``end_after_taken_6`` and ``end_after_taken_40`` (core)
     - ``cp_end_raised``, and ``cp_end_with_gap`` for the hole
   * - Disable with a request outstanding
     - ``feed_disable_with_request``, ``feed_disable_mid_request_frame``,
       whose script disables the feed as soon as a request frame is offered
       to a port that holds TREADY low, unit ``disable`` (recovery)
     - ``cp_disable_with_request``, ``cp_disable_mid_request_frame``
   * - A refused register write while enabled
     - ``feed_registers``, ``feed_interrupts``, unit ``refusals``
     - ``cp_refused_write``, ``cp_interrupt[REFUSED_WRITE]``
   * - COUNTER_CLEAR and a counter event, same cycle
     - ``feed_clear_race_24`` to ``feed_clear_race_27``, whose seeds step
       the clear past the end of a frame 1 cycle at a time, unit
       ``same_cycle``
     - ``cp_clear_meets_event``
   * - A W1C write and a new event of the same bit
     - ``feed_w1c_race_1`` to ``feed_w1c_race_15``, whose seeds step the
       write through a burst of gap beats 2 cycles at a time,
       ``feed_w1c_line_race_26`` to ``feed_w1c_line_race_31``, whose seeds
       step the write past line A going down 1 cycle at a time, unit
       ``same_cycle``
     - ``cp_w1c_meets_event``
   * - Reset in the middle of a frame
     - ``feed_reset_mid_frame``, unit ``reset_mid_frame`` (receiver),
       ``reset_mid_traffic`` (frame buffer)
     - ``cp_reset_mid_frame``

Points not reached
------------------

Every cover point can be reached at the ports, so none is waived, and
``dv/feed/coverage_waivers.txt`` lists no cover point. A point that no passed
top-level test hits fails the coverage target.
