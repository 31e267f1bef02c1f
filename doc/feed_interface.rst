Feed handler interface specification
====================================

The feed handler takes one market-data feed channel, published as sequenced
messages in MoldUDP64 packets on two multicast lines (A and B), and delivers
every message downstream exactly once and in sequence order. It keeps the
first good copy of each message from either line. A number missing from both
lines is a gap. The block first waits for the slower line, then asks the
venue's retransmission server for the missing range through its request port
and takes the answers on its recovery input. As a last resort it declares the
range lost and says so in the output stream. Every sequence number appears on
the egress exactly once, either as a message beat or inside a gap beat.

One instance handles one channel (one session and one sequence space). The
block has one clock and one synchronous, active-low reset, and every port is
on that clock. It is usable alone and shares its RAM wrapper, control-port
slave and counters with the quote consolidator of this repository.

Parameters
----------

================== ======= ===============================================
Name               Value   Meaning
================== ======= ===============================================
WINDOW             512     messages the reorder window holds (power of two)
FRAME_WORDS        1,024   64-bit words of each input's frame buffer
FRAME_DESCRIPTORS  32      frames each input's buffer can hold
MAX_MESSAGE        64      bytes of the longest message (fixed)
EGRESS_DEPTH       8       beats of the egress FIFO (fixed)
================== ======= ===============================================

The largest frame that the buffer admission reserves room for is 191 words
(1,522 bytes) when FRAME_WORDS is at least 764, and FRAME_WORDS / 4 words
otherwise. Only the product values are shipped. The proofs run the block at
WINDOW 4, FRAME_WORDS 16 and FRAME_DESCRIPTORS 4. The order proof also lowers
the largest count of a gap beat from 65,535 to 2, so that it reaches a gap
sent as several beats.

Ports
-----

=================== ====== ====== ==================================================
Port                Dir    Width  Description
=================== ====== ====== ==================================================
clk                 in     1      clock, 425 MHz target
rst_n               in     1      synchronous reset, active low
time_ns             in     64     time in nanoseconds, must never decrease
s_line_a_tvalid     in     1      line A, AXI4-Stream TVALID
s_line_a_tready     out    1      line A, TREADY
s_line_a_tdata      in     64     line A, TDATA, first byte of the frame in [7:0]
s_line_a_tkeep      in     8      line A, TKEEP
s_line_a_tlast      in     1      line A, TLAST
s_line_a_tuser      in     1      line A, TUSER, on the last beat: frame bad at the MAC
s_line_b_*          \-     \-     line B, as line A
s_recovery_*        \-     \-     recovery input (retransmission answers), as line A
m_request_tvalid    out    1      request frames, AXI4-Stream TVALID
m_request_tready    in     1      request frames, TREADY
m_request_tdata     out    64     request frames, TDATA
m_request_tkeep     out    8      request frames, TKEEP
m_request_tlast     out    1      request frames, TLAST
m_egress_tvalid     out    1      egress, AXI4-Stream TVALID
m_egress_tready     in     1      egress, TREADY
m_egress_tdata      out    512    egress, message bytes, first byte in [7:0]
m_egress_tkeep      out    64     egress, one bit per message byte
m_egress_tlast      out    1      egress, high on every beat
m_egress_tuser      out    148    egress, beat fields (see Egress beats)
s_axil_*            \-     \-     AXI4-Lite control port, 12-bit address, 32-bit data
irq                 out    1      interrupt, level, high while a masked status bit is set
=================== ====== ====== ==================================================

The three frame inputs carry Ethernet frames without FCS, eight bytes per beat.
TKEEP must be all ones on every beat but the last, and on the last beat it must
be contiguous from byte 0. ``s_*_tready`` is low while ``rst_n`` is low and
high in every other cycle, because a MAC cannot wait. A frame that the block
cannot store is taken and dropped whole. The request port and the egress obey
their TREADY, and hold TVALID and the beat until it is taken.

Frame checks
------------

Each input checks every frame as it streams in. The frame is stored, and its
verdict is known at its last beat. A frame is good when every check passes.
Otherwise its verdict is the first failing check in the order of the table.
Every frame that ends at an input adds one to that input's FRAMES counter
and exactly one to ACCEPTED or to one of the DROP counters, so FRAMES equals
ACCEPTED plus the sum of the drops.

================= ==================================================================
Verdict           The frame fails when
================= ==================================================================
DISABLED          the feed is disabled in any cycle from its first beat to its last
MAC_ERROR         TUSER is high on its last beat
LENGTH            it is shorter than 60 bytes, longer than 1,518 bytes (1,522 with
                  an 802.1Q tag), or its TKEEP breaks the rule above (a last beat
                  with TKEEP zero included)
PROTOCOL          its EtherType, after one optional 802.1Q tag (0x8100), is not
                  IPv4 (0x0800)
VERSION           the IPv4 version is not 4, the header length (IHL) is below 5, or
                  the frame ends before the IPv4 header and 8 bytes of UDP header
HEADER_CHECKSUM   the ones' complement sum of the IPv4 header is not 0xFFFF
FRAGMENT          the more-fragments flag is set or the fragment offset is not zero
PROTOCOL          the IPv4 protocol is not UDP (17)
ADDRESS           the IPv4 destination address differs from the input's filter
PORT              the UDP destination port differs from the input's filter
UDP_LENGTH        the IPv4 total length runs past the end of the frame, the UDP
                  length is below 8, or it is not the IPv4 total length minus the
                  IPv4 header
UDP_CHECKSUM      the UDP checksum field is not zero and the ones' complement sum of
                  the pseudo-header and datagram is not 0xFFFF
SHORT             the UDP payload is shorter than the 20-byte packet header
SESSION           session checking is on and the packet's session differs from SESSION
NO_ROOM           the frame buffer had no room at the first beat (see below)
================= ==================================================================

PROTOCOL appears twice, because the EtherType is checked before the IPv4
header and the IPv4 protocol after the fragment check. Bytes after the IPv4
datagram (Ethernet padding) are allowed and ignored. The UDP payload is the
UDP length minus 8 bytes, starting after the UDP header.

A good frame also updates the input's LAST_GOOD_TIME with its receive time,
which is the value of ``time_ns`` in the cycle its first beat was taken.

Frame buffer
------------

Each input stores frames whole before any of their bytes are read (store and
forward). At a frame's first beat the buffer admits it only if its data RAM
has room for a largest frame and a descriptor is free. A frame not admitted is
taken from the port and dropped whole, and counted as NO_ROOM, so storage
never runs out in the middle of a frame. A frame that fails another check is
still stored and its verdict marks it bad, and the buffer skips it in one step
without reading it. A frame that fails a check is counted under that check
even if it was also not admitted. NO_ROOM counts only frames that pass every
other check.

Packets and messages
--------------------

The UDP payload of a good frame is one MoldUDP64 packet, in network byte
order:

========= ====== ================================================================
Field     Bytes  Meaning
========= ====== ================================================================
session   10     session name
sequence  8      sequence number of the first message in the packet
count     2      messages in the packet; 0 is a heartbeat and 0xFFFF is end of
                 session, both with ``sequence`` the next number to be sent
messages  rest   each a 2-byte length L followed by L bytes
========= ====== ================================================================

Message i of a packet (counting from 0) has number ``sequence + i``. The block
carries messages of 6 to 64 bytes. A packet is malformed when a length field
is outside that range, when a length field or a message runs past the end of
the payload, when the payload ends before ``count`` messages, or when bytes
remain after ``count`` messages. A heartbeat or end-of-session packet with
more than 20 bytes is malformed too. The messages of a malformed packet before
the fault are delivered, the rest of the packet is discarded, and the packet
adds one to MALFORMED. A malformed heartbeat or end-of-session packet adds one
to MALFORMED only and has no other effect.

Once the feed has started, a packet with ``count`` from 1 to 0xFFFE whose
last claimed number ``sequence + count - 1`` is below E is skipped whole, and
adds one to SKIPPED. Its messages are not read or checked, and are not counted
as duplicates. The splitter may use a value of E up to a few cycles old, which
can only skip fewer packets. Heartbeats and end-of-session packets that are not
malformed add one to HEARTBEATS or END_PACKETS of their input, whether skipped
or not.

Ordering
--------

The block keeps two numbers for the feed. E is the next number to be sent on
the egress. H is one past the highest number known to exist. H is exclusive
and is never below E.

* A message with number n that is taken, or held beyond the window, raises H
  to n + 1 if that is higher.
* A heartbeat or end-of-session packet with sequence s from line A or B raises
  H to s if that is higher. The count of a packet is not trusted beyond the
  messages that arrive.

Start
~~~~~

The feed starts when it is enabled. If START_SEQ is not zero, E starts at
START_SEQ and H at START_SEQ. If START_SEQ is zero, E and H are set by the
first event (message, heartbeat or end of session) that the arbiter sees at
the head of line A or B, to its sequence number. When both lines present
their first event in the same cycle, the lower sequence number starts the
feed, and line A on equal numbers. The recovery input cannot start the feed.
Its events up to and including the cycle in which the feed starts are dropped
without adding to MESSAGES or DUPLICATES, while their frames and packets are
counted as usual. When the lines are already far
past START_SEQ, the block recovers at most the WINDOW/2 - 1 numbers before the
first message it holds, and older numbers are declared lost at once by the
forced loss below.

Arbitration
~~~~~~~~~~~

In every cycle the arbiter looks at the head of each of the three streams
(line A, line B, recovery). Each head is compared with the value E' that E
will have after the current cycle.

* A message head is a duplicate when its number is below E', when its number
  is in [E', E' + WINDOW) and the window holds it or is writing it, or when
  it equals the number of a message taken from another stream in the same
  cycle. The window's contents here are those after the current cycle's
  drain read and jump. Every
  duplicate head is dropped in the same cycle and adds one to DUPLICATES of
  its input.
* Of the message heads that are not duplicates and whose number is below
  E' + WINDOW, at most one is taken per cycle: the one with the lowest number,
  ties going to A, then B, then recovery. A taken message adds one to
  MESSAGES of its input.
* A message head whose number n is at or beyond E' + WINDOW stays at its head
  and is held. It raises H to n + 1 and asks for a forced loss (Gap
  recovery). The other streams are served meanwhile.
* A heartbeat or end-of-session head is taken at once. On line A or B it
  raises H as above, and the first end of session sets the end number to its
  sequence s, or to H as it was before that cycle if H is higher. A higher H
  means that a line has already shown numbers at or above s, so the two
  lines disagree. The block then keeps every number it knows of: the numbers
  below the end number are delivered or declared lost as usual, and the
  end-of-session beat carries the end number. On the recovery input a
  heartbeat or end of session has no effect.
* A message whose number is at or above the end number is dropped as a
  duplicate. In the cycle in which line A or B presents the first
  end-of-session head, the arbiter takes, holds and drops no message, so a
  message numbered s or higher at another head is dropped in the next cycle,
  and the end-of-session beat for s follows when E reaches s.

A taken message equal to E goes straight to the drain when the window holds
nothing for E, so the in-order case does not pass through the reorder RAM. A
taken message above E is written into the window at its number modulo WINDOW.

Window and drain
~~~~~~~~~~~~~~~~

The window holds the messages in [E, E + WINDOW). The drain sends the message
at E on the egress whenever the window holds it, advances E, and keeps sending
one beat per cycle while the following numbers are present. Egress
backpressure stops the drain. The window then fills, the arbiter holds the
streams, the splitters stop reading, and once a frame buffer has no room for a
largest frame, that input's frames are dropped as NO_ROOM. The numbers lost
this way are recovered like any other gap, as far as the forced loss allows.
When the first message that arrives after the drops lies WINDOW or more beyond
E, the numbers more than WINDOW/2 - 1 before it are declared lost.

When a loss is carried out, the drain sends one gap beat for [E, T) and moves
E to T. T is the lowest of these: the first number at or after E that the
window holds or is writing, H, the number n of every message waiting at a
stream head that is not a duplicate, and n - WINDOW/2 + 1 for a message n held
beyond the window (WINDOW/2 rounded down). Every loss is bounded this way,
forced or not, so no loss ever passes a message that the block has seen. The
forced bound leaves room for half a window of new messages after a forced
loss. With a bound of n - WINDOW + 1, a feed whose lines both lost more than a
window would need one forced loss for every later message, and the lines
would outrun the block. A loss with T equal to E sends
nothing. A loss does not change H. A gap longer than 65,535 numbers is sent as several gap beats, each of at
most 65,535, in order. A message taken while the loss is being decided shortens the gap to stop at
that message, which is then delivered. The arbiter takes and drops nothing from
the cycle before a loss is carried out up to that cycle. A message that
reaches its stream head in the cycle the loss would be carried out holds the
loss for one cycle, so that the message bounds T like every other waiting
message. A message below T therefore shortens the gap to stop at it, and one
at or above T is taken after the loss as usual. A frozen arbiter removes no
head, so each input can hold a loss at most once, and a loss is carried out at
most three cycles late. The gap beat is formed in the cycle after the loss is
carried out. After the feed starts and after every loss, the drain and the
arbiter wait three cycles before they act again, and no stall is shown in that
time. The window never holds a number outside [E, E + WINDOW).

When E reaches the end number, the drain sends one end-of-session beat with
that number. The feed then takes no further packets: every later packet on
every input is skipped (SKIPPED) until the feed is disabled and enabled again.

Gap recovery
------------

The feed is stalled while it has started, has not ended, E is below H, the
window neither holds nor is writing E, and no stream head carries E. A stall begins when this condition becomes true, and
ends when E advances. Each stall adds one to GAPS_OPENED. A stall that ends
because a message from line A or B was delivered at E adds one to
GAPS_FILLED. All times below are measured with ``time_ns`` against the
registers AB_WAIT, REQUEST_TIMEOUT and RETRY_LIMIT, and take effect at the next
comparison after they are written.

* When a stall has lasted AB_WAIT nanoseconds and no request is outstanding,
  the block decides to send a request for [E, T), where T is the lowest of H,
  E + MAX_REQUEST and the first number at or after E that the window held at
  the decision. When that lowest value is not above E, because a line
  delivered E in the cycle of the decision, T is E + 1 and the request asks
  for E alone, so the count of a request is never zero. A number written into
  the window in the last few cycles before the decision can be left out of
  that search, so a request may also ask for numbers that are already held.
  Their answers are dropped as duplicates. The range is fixed at the decision.
* A request is done when E reaches or passes the end of its range. If a stall
  remains then, the next request is decided at once, without a further
  AB_WAIT.
* REQUEST_TIMEOUT runs from the decision to send. If E does not advance for
  REQUEST_TIMEOUT nanoseconds while the stall lasts, the request is repeated from the current E and
  adds one to REPEATS. A request whose frame has not started on the request
  port when its timeout ends is withdrawn and also counts as a repeat, so a
  request port that holds TREADY low delays a loss but never prevents it. A
  frame has started once its first beat is valid. A withdrawn frame never
  starts later, even when the port becomes free in the cycle of the repeat
  or loss decision.
* After RETRY_LIMIT repeats without an advance of E, the next timeout declares
  the front gap lost: the drain sends a gap beat for [E, T) with T as in
  Window and drain. Every advance of E clears the repeat count and restarts
  the timeout.
* With RETRY_LIMIT zero, or with recovery disabled (CONTROL.RECOVERY_ENABLE
  low), a stall that lasts AB_WAIT is declared lost directly, and no request
  is sent.
* A held message beyond the window forces the front gap to be declared lost
  at once, repeatedly, until the message fits. Each such gap beat adds one to
  FORCED. Nothing is forced while the window holds E, because the drain will
  move E.

Answers arrive on the recovery input as ordinary packets and pass through the
arbiter like a third line. An answer that comes after its range was declared
lost is below E and is dropped as a duplicate. REQUESTS counts request frames
whose first beat was taken by the request port. RECOVERED counts messages
taken from the recovery input. LOST counts numbers declared lost, and GAP_LOST
in INTERRUPT_STATUS is set by every gap beat.

Stall bound
~~~~~~~~~~~

Every stall ends within a bound set by the timer registers. Let θ be the
first cycle whose ``time_ns`` is at least W above its value in the cycle the
stall began. E has advanced no later than cycle θ + 3 × N + 2 + 5 + A.

====== ======================================================================
Term   Value
====== ======================================================================
W      AB_WAIT + (RETRY_LIMIT + 1) × REQUEST_TIMEOUT nanoseconds, or AB_WAIT
       alone with RETRY_LIMIT zero or recovery disabled
N      timer decisions: RETRY_LIMIT + 2 (the first request, the repeats and
       the loss), or 1 with RETRY_LIMIT zero or recovery disabled
3      cycles of each decision, two for the comparison of ``time_ns`` with
       the timer and one because a timer starts or runs out on a cycle
       boundary
2      cycles by which the first timer can start late, because a request of
       the stall before is found done up to four cycles after its decision
5      cycles of the drain, from the loss decision to the move of E: one to
       pass the loss to the window, three for the search for the first
       present number and one to move E
A      commit cycles in which a message head reaches its stream and holds
       the loss for one more cycle (Window and drain), at most one for each
       input
====== ======================================================================

The bound holds while ``time_ns`` rises by the same step in every cycle,
AB_WAIT is larger than that step, REQUEST_TIMEOUT is not zero, the egress
holds TREADY high, and neither the timer registers nor
CONTROL.RECOVERY_ENABLE are written. Egress backpressure can hold the drain
for any time. A forced loss comes earlier. STATUS.STALL follows the stall
condition two cycles late. At the reset values, a step of 2 ns and no message
holding the loss, W is 4,010,000 ns and the cycles after θ are 22.

Request frames
~~~~~~~~~~~~~~

A request is a 62-byte frame built from the request template registers, sent
as eight beats with TKEEP 0xFF on the first seven and 0x3F on the last, which
carries TLAST.

====== ===== ===================================================================
Bytes  Size  Content
====== ===== ===================================================================
0      6     DESTINATION_MAC, most significant byte first
6      6     SOURCE_MAC
12     2     0x0800
14     1     0x45
15     1     TYPE_OF_SERVICE
16     2     total length 48
18     2     identification 0
20     2     0x4000 (do not fragment)
22     1     TIME_TO_LIVE
23     1     17
24     2     IPv4 header checksum, computed by the block
26     4     SOURCE_ADDRESS
30     4     DESTINATION_ADDRESS
34     2     SOURCE_PORT
36     2     DESTINATION_PORT
38     2     UDP length 28
40     2     UDP checksum 0
42     10    SESSION
52     8     first number wanted
60     2     count of numbers wanted
====== ===== ===================================================================

Multi-byte fields are in network byte order. The first beat of a request
frame, first or repeated, is valid within 8 cycles of the decision to send it
when no earlier frame is still on the request port. A frame already on the
port is finished first, and the new frame follows it.

Egress beats
------------

Every egress beat is one message, one gap or the end of session, with TLAST
high. A message beat carries the message bytes in TDATA with the first byte in
[7:0], and TKEEP has one bit set per byte from bit 0. TDATA bytes past the
message are zero. A gap or end-of-session beat has TDATA and TKEEP zero. TUSER holds these fields:

======== ======== ==================================================================
Bits     Field    Meaning
======== ======== ==================================================================
[1:0]    kind     0 message, 1 gap, 2 end of session
[3:2]    source   input that delivered the message (0 A, 1 B, 2 recovery), 3 for
                  a gap or end-of-session beat
[67:4]   sequence message number, first number of a gap, or the end number
[83:68]  count    numbers the beat stands for: 1 for a message, the gap length,
                  0 for end of session
[147:84] time     receive time of the frame that delivered the message, or
                  ``time_ns`` when a gap or end-of-session beat is formed
======== ======== ==================================================================

The sequence of each beat equals the sequence plus the count of the beat before
it, from the first beat after the start to the end of session. The data of
every message is that of the first copy taken.

Latency and rate
----------------

With both lines sending back-to-back frames of 64 to 1,518 bytes with the same
content at a skew that the window covers, and the egress always ready, no
frame is dropped and every message is delivered once and in order. A backlog
drains at one egress beat per cycle.

The latency of a message is counted from the cycle its frame's last beat is
taken at the input to the cycle its egress beat is first valid. The goal is 24
cycles for a message that is in order, with the egress ready and no earlier
message still queued for the egress. Each message queued ahead of it adds one
cycle to the goal. The goal concerns the first message of a frame, because
the later messages of a frame wait for the frame buffer, which is read at one
word per cycle.

Control port
------------

The control port is an AXI4-Lite slave with 32-bit data and a 4 KiB address
space, with the same rules as the consolidator's. A write is accepted when its
address and data are both valid, and the slave keeps at most one write and one
read in progress. When a read and a write are offered in the same cycle the
write is accepted first. A write takes effect at the end of the cycle after it
is accepted, and its response is valid from the next cycle. A read returns
the register's value at the end of the cycle in which its address is
accepted, with RVALID two cycles after that cycle. Address bits [1:0]
are ignored. Writes to read-write registers honour WSTRB byte by byte, and for
action and write-one-to-clear registers a byte with its strobe low is taken as
zero. An address not in the tables below returns SLVERR, with a read returning
zero. A write to a read-only register returns SLVERR and has no effect.
Neither sets REFUSED_WRITE. Bits of a register that the tables
below do not name read as zero and ignore writes, and COUNTER_CLEAR reads as
zero with OKAY. The range check of MAX_REQUEST applies to the value after the
WSTRB merge.

A write to START_SEQ, the session registers, the filters or the request
template while CONTROL.ENABLE is set is refused. It returns SLVERR, leaves the
register unchanged and sets REFUSED_WRITE in INTERRUPT_STATUS. So is a write of
MAX_REQUEST outside 1 to WINDOW, whatever the state of the feed.

Registers
~~~~~~~~~

========= ==================== ====== ============ =============================================
Address   Name                 Access Reset        Description
========= ==================== ====== ============ =============================================
0x000     ID                   RO     0x47460100   [31:16] block code 0x4746, [15:8] major and
                                                   [7:0] minor version
0x004     PARAMETERS           RO     see text     [7:0] log2 WINDOW, [15:8] log2 FRAME_WORDS,
                                                   [23:16] FRAME_DESCRIPTORS, [31:24] MAX_MESSAGE
0x008     CONTROL              RW     0x2          [0] ENABLE, [1] RECOVERY_ENABLE
0x00C     STATUS               RO     0            [0] ENABLED, [1] STARTED, [2] ENDED,
                                                   [3] STALL, [4] REQUEST_OUTSTANDING,
                                                   [8] LINE_A_UP, [9] LINE_B_UP
0x010     INTERRUPT_STATUS     W1C    0            [0] LINE_A_DOWN, [1] LINE_B_DOWN,
                                                   [2] GAP_LOST, [3] END_OF_SESSION,
                                                   [4] REFUSED_WRITE
0x014     INTERRUPT_MASK       RW     0            same bits, 1 lets the source drive ``irq``
0x018     COUNTER_CLEAR        WO     0            [0] write 1 to clear every counter,
                                                   LAST_GOOD_TIME and WINDOW_PEAK
0x020     START_SEQ_LO         RW     0            [31:0] of START_SEQ, refused while enabled
0x024     START_SEQ_HI         RW     0            [63:32] of START_SEQ, refused while enabled
0x028     EXPECTED_LO          RO     0            [31:0] of E; the read captures [63:32]
0x02C     EXPECTED_HI          RO     0            capture register
0x030     HIGHEST_LO           RO     0            [31:0] of H; the read captures [63:32]
0x034     HIGHEST_HI           RO     0            capture register
0x038     WINDOW_PEAK          RO     0            [9:0] most messages held in the window
0x040     AB_WAIT              RW     10000        [31:0] nanoseconds
0x044     REQUEST_TIMEOUT      RW     1000000      [31:0] nanoseconds
0x048     RETRY_LIMIT          RW     3            [7:0] repeats before a loss
0x04C     MAX_REQUEST          RW     WINDOW       [15:0] numbers per request, 1 to WINDOW
0x050     LINE_TIMEOUT         RW     1000000      [31:0] nanoseconds
0x060     SESSION_0            RW     0            session bytes 0 to 3, byte 0 in [7:0]
0x064     SESSION_1            RW     0            session bytes 4 to 7, byte 4 in [7:0]
0x068     SESSION_2            RW     0            [15:0] session bytes 8 and 9, byte 8 in
                                                   [7:0], [16] SESSION_CHECK
========= ==================== ====== ============ =============================================

At the product parameters PARAMETERS reads 0x40200A09. The three session
registers are refused while the feed is enabled. Byte 0 of the session is the
first byte of the field in the packet. STATUS.STALL and REQUEST_OUTSTANDING
follow the definitions in Gap recovery. REQUEST_OUTSTANDING is set in the
cycle of the decision to send and cleared in the cycle in which a loss is
decided or the request is found done. A request is found done in the first
cycle in which E is at or past the end of its range, and no earlier than the
fourth cycle after the latest decision to send. ENDED is set as the drain
forms the end-of-session beat, two cycles before that beat can first be valid
on the egress, and is cleared by the next enable.

The EXPECTED and HIGHEST pairs and every 48- or 64-bit counter share one
capture register: a read of a low word captures the upper bits of that value,
and a read of any high word returns the capture register. Read the low word
first. COUNTER_CLEAR does not clear the capture register.

Input filters and request template
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The filter of input i (0 A, 1 B, 2 recovery) is at 0x080 + 16i. The request
template is at 0x100. Every register here is read-write, resets to zero and is
refused while the feed is enabled.

======== ===================== ===============================================
Address  Name                  Description
======== ===================== ===============================================
+0x000   FILTER_ADDRESS        [31:0] IPv4 destination address the input takes
+0x004   FILTER_PORT           [15:0] UDP destination port the input takes
0x100    DESTINATION_MAC_LO    [31:0] bits [31:0] of the destination MAC
0x104    DESTINATION_MAC_HI    [15:0] bits [47:32]
0x108    SOURCE_MAC_LO         [31:0] bits [31:0] of the source MAC
0x10C    SOURCE_MAC_HI         [15:0] bits [47:32]
0x110    SOURCE_ADDRESS        [31:0] IPv4 source address
0x114    DESTINATION_ADDRESS   [31:0] IPv4 destination address
0x118    PORTS                 [31:16] UDP source port, [15:0] destination port
0x11C    IP_FIELDS             [7:0] TIME_TO_LIVE, [15:8] TYPE_OF_SERVICE
======== ===================== ===============================================

Counters
~~~~~~~~

Every counter is 48 bits wide, read as a low word at its address and a high
word ([15:0] holding bits [47:32]) at the address plus 4. The counters of
input i are at 0x400 + 256i, the feed's at 0x700. Counters do not stick at
their maximum. COUNTER_CLEAR clears them. A counter counts an event in the
cycle after the unit reports it, so a read can miss an event of the last two
cycles, and an event reported in the cycle before a clear takes effect is
lost.

====== ===================== =================================================
Offset Name                  Counts
====== ===================== =================================================
0x00   FRAMES                frames that ended at the input
0x08   ACCEPTED              good frames stored
0x10   DROP_MAC_ERROR        frames dropped with each verdict of Frame checks
0x18   DROP_LENGTH
0x20   DROP_VERSION
0x28   DROP_HEADER_CHECKS    UM
0x30   DROP_FRAGMENT
0x38   DROP_PROTOCOL
0x40   DROP_ADDRESS
0x48   DROP_PORT
0x50   DROP_UDP_LENGTH
0x58   DROP_UDP_CHECKSUM
0x60   DROP_SHORT
0x68   DROP_SESSION
0x70   DROP_DISABLED
0x78   DROP_NO_ROOM
0x80   MALFORMED             malformed packets
0x88   SKIPPED               packets skipped whole
0x90   HEARTBEATS            heartbeat packets
0x98   END_PACKETS           end-of-session packets
0xA0   MESSAGES              messages taken by the arbiter
0xA8   DUPLICATES            message heads dropped as duplicates
0xB0   LAST_GOOD_TIME        64 bits, receive time of the last good frame
====== ===================== =================================================

====== ================= =====================================================
Offset Name              Counts
====== ================= =====================================================
0x00   DELIVERED         message beats passed to the egress FIFO
0x08   GAPS_OPENED       stalls begun
0x10   GAPS_FILLED       stalls ended by a message from line A or B
0x18   REQUESTS          request frames sent
0x20   REPEATS           request timeouts without progress, withdrawn
                         requests included
0x28   RECOVERED         messages taken from the recovery input
0x30   LOST              numbers declared lost, forced losses included
0x38   FORCED            gap beats of forced losses
====== ================= =====================================================

Lines and interrupts
~~~~~~~~~~~~~~~~~~~~

Line A or B is up from its first good frame until LINE_TIMEOUT nanoseconds
pass without one, timed from ``time_ns`` of the third cycle after the frame's
last beat is taken, and is then down until its next good frame. A read
accepted from the fourth cycle after that beat shows the line up, and one
accepted from the third cycle after the first cycle whose ``time_ns`` is
LINE_TIMEOUT or more above that time shows it down. With LINE_TIMEOUT zero
an up line stays up. A line going from up to down sets its LINE_DOWN bit.
GAP_LOST is set by every gap beat, END_OF_SESSION by the end-of-session beat,
and REFUSED_WRITE by every refused write. ``irq`` is high
while any bit of INTERRUPT_STATUS is set with its bit of INTERRUPT_MASK.

Enable and disable
------------------

Writing CONTROL.ENABLE from 0 to 1 starts the feed as described in Start.
Writing it from 1 to 0 stops the feed at once: the window, E, H, the stall and
any outstanding request are cleared (STATUS then shows neither started nor
stalled, and EXPECTED and HIGHEST read zero), the frames held in the frame buffers are
discarded, and every frame that is at an input when it is disabled is dropped
as DISABLED. A request frame already started on the request port is finished.
Beats already in the egress FIFO still leave. Counters keep their values.

Reset
-----

``rst_n`` must be held low for at least one cycle. Reset returns every
register to its reset value, clears all state, empties every buffer and FIFO
and forgets E and H. The block has one clock domain, so there is no partial
reset. During reset no port accepts a transfer: the frame inputs' TREADY, the
control port's ready and valid signals, and TVALID on the egress and request
ports are low from the first cycle in which ``rst_n`` is low. A reset can end in the middle of a frame, and an input cannot tell, so after
reset each input treats its stream as inside a frame until it sees TLAST. The
beats up to and including that TLAST are discarded and counted nowhere, even
when they form a whole frame that started long after the reset. A frame that starts in the first
cycle after reset is therefore discarded in the same way, and the next frame
is received normally. The control port accepts a transfer in the first cycle
after reset.

Requests that meet
------------------

=================================================== ============================================================
Case                                                Outcome
=================================================== ============================================================
The same message at the heads of A and B in one     A's copy is taken and B's is dropped as a duplicate in the
cycle                                               same cycle
The same message at a line and the recovery input   the line's copy is taken, the other is a duplicate
A line fills a hole in the cycle its request is     the message is delivered; the request still goes out and
decided                                             is done once E passes its range
A message taken while a loss is decided or carried  the gap stops at the message, which is delivered
out
A message reaches its head in the cycle a loss      the loss waits one cycle; below T the gap stops at the
would be carried out                                message, at or above T the message follows the gap
An answer after its range was declared lost         below E, dropped as a duplicate
A message held beyond the window, egress stalled    nothing is forced while the window holds E; once E is
                                                    absent, forced losses move E until the message fits
Heartbeat above H                                   H rises, which can start a stall for the tail
End of session while a gap is pending               the gap is recovered or declared lost first, then the
                                                    end-of-session beat follows
End of session s on a line and a message numbered   the message is dropped as a duplicate, and the
s or higher at another head in one cycle            end-of-session beat is sent when E reaches s
End of session s after a message numbered s or      the end number is H, the numbers below it are delivered
higher was taken                                    or declared lost, then the end-of-session beat for H
Disable with a request outstanding                  the request is forgotten; a started request frame is
                                                    finished; later answers find a cleared feed
RECOVERY_ENABLE cleared with a request outstanding  no further request is sent; the front gap is declared
                                                    lost when the outstanding request times out, and no
                                                    repeat is counted
A refused register write while enabled              SLVERR, the register keeps its value, REFUSED_WRITE is set
COUNTER_CLEAR and a counter event, same cycle       the clear wins and the event is not counted
A W1C write and a new event of the same bit         the bit stays set
Reset in the middle of a frame                      the rest of that frame is discarded at the input
=================================================== ============================================================

Protocol models
---------------

The ordering and replay rules above were model-checked in Murphi before the
arbiter, window and recovery were written (``make model``, which runs outside
CI). The message model runs lines A and B that lose frames but keep their
order, heartbeats, end of session, a retransmission server that answers fully,
partly, late or never, and timer expiries as free events, over five messages
with a window of three. The pipeline model runs the arbiter, the window with
its RAM read latency, bitmap, write stage, drain, bypasses, first-present
search and jumps cycle by cycle, over four messages with a window of two. Both
check that every valid bit stands for its own number in [E, E + WINDOW), that
each number is delivered once with the data of its first copy, that the output
is contiguous, that no number the block holds or sees is declared lost, and
that end of session stays reachable. The pipeline model also checks that a
loss is not put off for good: a commit waits for a newly arrived message at
most once for each input. Its cover points show a commit that waits, a jump
after a wait that leaves the message beyond it, and one that stops at the
message. Both models pass.

The models leave out packets of more than one message (so whole-packet skips),
malformed packets, bad frames and the frame buffers, timer values, the request
port handshake, withdrawn requests, disable, gap beats longer than the count
field, and fairness (liveness is the reachability of end of session). The
pipeline model also leaves out heartbeats, the start from a packet and the
retry count. These are covered by the simulation tests and the proofs.
Neither model sends a message at or above the end of session, which a
consistent feed never does, so that case is checked only by the unit cases
``end_beside_message``.

Each case the models found while their rules were settled is a directed test
of the arbiter and window testbench, under the name given here. E starts at 1
and the window holds two messages unless stated.

===== ============================================================ =========================================
Case  What went wrong before the rule                              Rule
===== ============================================================ =========================================
M1    Both lines lose 1 and 2, and 3 is held beyond the window.    Holding a message raises H to n + 1.
      H stayed at E, so no loss could move E and the feed hung.
M2    As M1, with the forced loss taken up to H = 4. The held 3    A forced loss stops below n.
      was declared lost.
M3    Recovery off. A heartbeat of 1 arrives before any message.   H is exclusive.
      Read as inclusive, H became 2 and 1 was declared lost
      before it was sent.
M4    Both lines lose 1 and 2, and 3 is held. The stall timer,     Every loss is bounded by every held
      not the forced loss, declared [1, 4) and passed the held 3.  message.
M5    A loss was declared empty while a head carried E.            A head carrying E ends the stall, and a
                                                                   loss with T = E sends nothing.
P1    A's 1 goes to the drain, so E becomes 2, while the window    Heads are checked against the E of the
      drains 2 and the recovery head holds 2. Checked against      next cycle.
      the current E, 2 was taken twice.
P2    B's 2 is taken, and A's 2 reaches its head while that write  The duplicate check includes the
      lands. A's 2 was taken twice.                                landing write.
P3    E is 2, held in slot 0, and B's 4 is at its head while the   The duplicate check uses the bitmap after
      drain reads 2. Slot 0's old bit dropped 4 as a duplicate.    the cycle's read and jump.
P4    The egress is full, so B's 3 is written. The drain then      A read of an entry being written is served
      reads 3 in the cycle its write lands and got the old word.   from the write stage.
P5    A's 1 goes to the drain and B's 3 is taken as a loss search  A landing write lowers the running
      starts. The jump passed 3 while its slot held it (review     search's result, so the jump stops at 3.
      row FR-2).
P6    Both lines lose 1 and 2, and B's 3 is held. The jump went    T is at most n - WINDOW/2 + 1.
      to H = 4 and passed the held 3 (review row FR-1).
P7    B's 4 is held and a search runs. A recovery 2 reaches its    T is at most every waiting head's number,
      head in the commit cycle, and the jump to 3 dropped it.      so the jump is cancelled.
P8    B's 2 is written and a loss search finds it. No head waits   A message head that arrives in the commit
      in the cycle before the commit, so the registered head       cycle holds the commit for one cycle, so
      limit is empty, and recovery 1 reaches its head in the       that its number bounds T (P9).
      commit cycle. The jump to 2 passed it.
P9    P8 was first fixed by cancelling the loss for every head     A commit waits one cycle for each newly
      that arrives in the commit cycle, which decides it again.    arrived message instead of cancelling.
      E is 2, 3 is in the window and [2, 3) is to be lost. A       Each input can make it wait at most once.
      recovery copy of 3 reaches its head in every commit cycle,
      and every commit was cancelled (progress check). Messages
      above the gap that arrive in step with the decisions do
      the same in the block (review row FR-9).
===== ============================================================ =========================================

Two rules were checked for P9. Cancelling only for a message below T passed,
but it needs each arriving number compared with T in the commit cycle, after
the pick of T, which already takes most of the clock. Holding the commit
passed as well and needs no compare: a message below T then shortens the gap
to stop at it, which gives the gap that a cancel and a second decision would
give, four cycles sooner. The block holds the commit. The unit cases of P9 are
``line_beyond_gap_at_commit_0`` to ``_3`` and ``copy_beyond_gap_at_commit_0``
to ``_3``, which present a message every fourth cycle at each phase of the
commit.
