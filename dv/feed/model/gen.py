#!/usr/bin/env python3
# Feed handler case generator

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import feed_model as fm  # noqa: E402

GENERATOR = "dv/feed/model/gen.py"
CASES = {}
MAX_BODY = fm.MAX_PAYLOAD - fm.PACKET_HEADER
FIRST_CYCLE = 20

# Cycles by which a line's fill of a hole trails the request decision at seed 0
FILL_OFFSET = -3

# Cycles by which a late answer trails the loss decision at seed 0
LOSS_OFFSET = -60

# Cycles from a frame's last beat by which its first message has been taken, the latency goal
TAKEN_AFTER_FRAME = 24

# Reset sweeps: the run cycle of seed 16's reset inside the 6-byte message
# traffic, and the cycles from the model's estimate of the gap beat, the
# request decision and the end-of-session beat to seed 16's reset. These
# place seed 16 two cycles before the gap or end-of-session beat is first
# valid and four cycles into the request frame, and the seeds reach 16
# cycles either side. A held port is held from RESET_HOLD_LEAD cycles before
# the earliest reset of its sweep.
RESET_MESSAGE_AT = 700
RESET_GAP_OFFSET = 19
RESET_REQUEST_OFFSET = 26
RESET_END_OFFSET = 8
RESET_HOLD_LEAD = 2

# Run cycles from a reset to the new session's first frame, after the checks of the block
RESTART_AFTER = 3000


def case(function):
    CASES[function.__name__] = function
    return function


class Venue:
    """The venue's side of a session: numbered messages, packed into packets and frames."""

    def __init__(self, feed, first, sizes=(6, 64)):
        self.feed = feed
        self.next = first
        self.sizes = sizes
        self.rng = feed.rng

    def message(self, seq):
        if seq not in self.feed.messages:
            self.feed.messages[seq] = fm.message_bytes(seq, self.rng.randint(*self.sizes))
        return self.feed.messages[seq]

    def packets(self, total, per_packet=None):
        """Payloads of packets carrying the next total numbers."""
        payloads = []
        while total > 0:
            limit = per_packet or self.rng.randint(1, 40)
            messages = []
            used = 0
            while total > 0 and len(messages) < limit:
                data = self.message(self.next + len(messages))
                if used + 2 + len(data) > MAX_BODY:
                    break
                messages.append(data)
                used += 2 + len(data)
                total -= 1
            payloads.append((self.next, fm.packet(self.feed.session, self.next, messages)))
            self.next += len(messages)
        return payloads

    def heartbeat(self):
        return self.next, fm.packet(self.feed.session, self.next, [], count=fm.HEARTBEAT)

    def end(self):
        self.feed.end_number = self.next
        return self.next, fm.packet(self.feed.session, self.next, [], count=fm.END_OF_SESSION)


class Line:
    """Frames of one input placed back to back or at given cycles."""

    def __init__(self, feed, source, start=FIRST_CYCLE):
        self.feed = feed
        self.source = source
        self.cycle = start

    def send(self, payload, shape=None, gap=0, tuser=False, keep_ok=True, data=None):
        data = data if data is not None else fm.build_frame(payload, self.feed.networks[self.source], shape)
        frame = self.feed.add_frame(self.source, self.cycle + gap, data, tuser, keep_ok)
        self.cycle = frame.cycle + frame.beats
        return frame

    def wait(self, cycles):
        self.cycle += cycles


def new_case(name, seed):
    feed = fm.Case(name, seed)
    feed.rng = random.Random(f"{name}:{seed}")
    return feed


def stream(feed, venue, total, lines, per_packet=None, skew=(0, 0), drop=None, spacing=0, heartbeat_every=0):
    """Send the next total numbers on the given lines with the same content, dropping where told."""
    drop = drop or (lambda line, index: False)
    payloads = venue.packets(total, per_packet)
    for number, line in enumerate(lines):
        line.wait(skew[number])
    for index, (seq, payload) in enumerate(payloads):
        for line in lines:
            if drop(line.source, index):
                line.wait((len(payload) + 50) // 8)
                continue
            line.send(payload, gap=spacing)
            if heartbeat_every and index % heartbeat_every == heartbeat_every - 1:
                line.send(fm.packet(feed.session, venue.next if index == len(payloads) - 1 else
                                    payloads[index + 1][0], [], count=fm.HEARTBEAT))
    return payloads


def finish(feed, venue, lines, gap=40):
    seq, payload = venue.end()
    for line in lines:
        line.send(payload, gap=gap)


# In-order traffic on line A
@case
def a_small(feed):
    venue = Venue(feed, 1000, (6, 16))
    line = Line(feed, fm.INPUT_A)
    stream(feed, venue, 300, [line], heartbeat_every=5)
    finish(feed, venue, [line])
    feed.clean = True


@case
def a_large(feed):
    venue = Venue(feed, 50, (48, 64))
    line = Line(feed, fm.INPUT_A)
    stream(feed, venue, 200, [line], heartbeat_every=7)
    finish(feed, venue, [line])
    feed.clean = True


@case
def a_mixed(feed):
    venue = Venue(feed, 1, (6, 64))
    line = Line(feed, fm.INPUT_A)
    stream(feed, venue, 12, [line], per_packet=1)
    venue.sizes = (6, 6)
    stream(feed, venue, 182 * 2, [line], per_packet=182)
    venue.sizes = (6, 64)
    stream(feed, venue, 200, [line], spacing=3)
    line.send(venue.heartbeat()[1])
    stream(feed, venue, 20, [line], per_packet=1)
    finish(feed, venue, [line])
    feed.clean = True


@case
def a_shapes(feed):
    venue = Venue(feed, 7, (6, 64))
    line = Line(feed, fm.INPUT_A)
    shapes = [fm.FrameShape(vlan=True), fm.FrameShape(ip_options=3), fm.FrameShape(udp_checksum=False),
              fm.FrameShape(padding=13), fm.FrameShape(vlan=True, ip_options=1, udp_checksum=False)]
    for shape in shapes * 3:
        total = feed.rng.randint(1, 30)
        seq, payload = venue.packets(total, per_packet=total)[0]
        line.send(payload, shape)
    finish(feed, venue, [line])
    feed.clean = True


# Both lines
@case
def ab_skew(feed):
    venue = Venue(feed, 500, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 400, [line_a, line_b], skew=(0, 37))
    finish(feed, venue, [line_a, line_b])
    feed.clean = True


@case
def ab_skew_b_first(feed):
    venue = Venue(feed, 500, (6, 40))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 400, [line_a, line_b], skew=(90, 0))
    finish(feed, venue, [line_a, line_b])


@case
def ab_same_cycle(feed):
    venue = Venue(feed, 10, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 300, [line_a, line_b])
    finish(feed, venue, [line_a, line_b])
    feed.clean = True


@case
def a_loss_b_fill(feed):
    venue = Venue(feed, 100, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 500, [line_a, line_b], skew=(0, 25),
           drop=lambda source, index: source == fm.INPUT_A and index % 4 == 2)
    finish(feed, venue, [line_a, line_b])
    feed.ab_wait = 100000


# Holes on both lines, filled by the retransmission server
def both_lost(feed, mode, recovery=True, delay=20):
    venue = Venue(feed, 2000, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 300, [line_a, line_b], skew=(0, 11), per_packet=10,
           drop=lambda source, index: index in (5, 6, 17))
    finish(feed, venue, [line_a, line_b])
    feed.server = {"mode": mode, "delay": delay, "per_packet": 10, "fraction": 100}
    feed.recovery_enable = recovery


@case
def both_lost_prompt(feed):
    both_lost(feed, "prompt")


@case
def both_lost_partial(feed):
    both_lost(feed, "partial")
    feed.server["per_packet"] = 3
    feed.server["fraction"] = 50


@case
def both_lost_never(feed):
    both_lost(feed, "never")


@case
def both_lost_no_recovery(feed):
    both_lost(feed, "prompt", recovery=False)


@case
def answer_after_loss(feed):
    both_lost(feed, "late", delay=4000)
    feed.retry_limit = 1
    feed.request_timeout = 1000
    feed.server_late_risk = True


@case
def answer_held_past_loss(feed):
    both_lost(feed, "after_loss", delay=5)
    feed.retry_limit = 1
    feed.request_timeout = 1000


@case
def answer_at_loss(feed):
    # Answer about when the second timeout declares the range lost, the seed
    # moving the answer by 4 cycles a step
    feed.retry_limit = 1
    feed.request_timeout = 1600
    both_lost(feed, "late", delay=2 * feed.request_timeout // feed.time_step + 4 * (feed.seed % 16 - 8))
    feed.server_late_risk = True


def send_with_hole(venue, line_a):
    # Send 200 messages on line A with the fourth packet left out, and give
    # that packet and the end cycle of the frame after it, which opens the stall
    hole = None
    reveal_end = 0
    for index, (seq, payload) in enumerate(venue.packets(200, per_packet=20)):
        if index == 3:
            hole = payload
            line_a.wait(40)
            continue
        frame = line_a.send(payload)
        if index == 4:
            reveal_end = frame.cycle + frame.beats
    return hole, reveal_end


@case
def fill_at_request(feed):
    # Line B carries only the packet that line A loses, and its frame ends
    # AB_WAIT after the end of A's next frame, which opens the stall. Both
    # frames pass the same pipeline, so the seed moves B's copy across the
    # request decision one cycle a step. The content is the same for every seed.
    feed.rng = random.Random("fill_at_request")
    venue = Venue(feed, 300, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    feed.ab_wait = 200
    hole, reveal_end = send_with_hole(venue, line_a)
    copy = fm.build_frame(hole, feed.networks[fm.INPUT_B])
    line_b.cycle = reveal_end + feed.ab_wait // feed.time_step + FILL_OFFSET + feed.seed % 16 - (len(copy) + 7) // 8
    line_b.send(hole)
    finish(feed, venue, [line_a, line_b])


@case
def line_and_answer(feed):
    # Line A loses a packet and line B carries it long after the request. The
    # server holds its answer, the same packet, until the cycle in which B's
    # frame starts, so both copies reach the arbiter together.
    feed.rng = random.Random("line_and_answer")
    venue = Venue(feed, 300, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    feed.ab_wait = 200
    payloads = venue.packets(200, per_packet=20)
    for index, (seq, payload) in enumerate(payloads):
        if index == 3:
            hole_seq, hole = seq, payload
            line_a.wait(40)
            continue
        frame = line_a.send(payload)
        if index == 4:
            reveal_end = frame.cycle + frame.beats
    line_b.cycle = reveal_end + feed.ab_wait // feed.time_step + 150
    line_b.send(hole)
    feed.aligns = [(hole_seq, line_b.cycle - (len(fm.build_frame(hole, feed.networks[fm.INPUT_B])) + 7) // 8)]
    feed.server = {"mode": "prompt", "delay": 5, "per_packet": 20, "fraction": 100}
    finish(feed, venue, [line_a, line_b])


@case
def loss_shortened(feed):
    # The server answers only the second half of each range, late, and the
    # seed moves the answer one cycle a step across the loss decision that
    # follows the second timeout. The content is the same for every seed.
    feed.rng = random.Random("loss_shortened")
    feed.retry_limit = 1
    feed.request_timeout = 1600
    delay = 2 * feed.request_timeout // feed.time_step + LOSS_OFFSET + feed.seed % 16 - 8
    both_lost(feed, "tail", delay=delay)
    feed.server["fraction"] = 50
    feed.server["per_packet"] = 5
    feed.server_late_risk = True


@case
def both_lost_impaired(feed):
    # Every answer frame follows an impaired copy of itself, and the copies
    # take each drop verdict of the frame checks in turn
    both_lost(feed, "prompt")
    feed.server["per_packet"] = 2
    feed.server_impair = 1


@case
def recovery_before_start(feed):
    # A stale answer reaches the recovery input after the enable and before
    # either line starts the feed, with numbers below the lines' first
    venue = Venue(feed, 700, (6, 64))
    recovery = Line(feed, fm.INPUT_RECOVERY, 5)
    stale = [fm.message_bytes(seq, 20) for seq in range(690, 700)]
    recovery.send(fm.packet(feed.session, 690, stale))
    line_a = Line(feed, fm.INPUT_A, 400)
    line_b = Line(feed, fm.INPUT_B, 400)
    stream(feed, venue, 200, [line_a, line_b], skew=(0, 9), per_packet=20)
    finish(feed, venue, [line_a, line_b])
    feed.clean = True


@case
def start_b_lower(feed):
    # Both lines' first frames start in the same cycle and have the same
    # size, and line B's starts at the lower number
    venue = Venue(feed, 4000, (20, 20))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    payloads = venue.packets(300, per_packet=10)
    for seq, payload in payloads[1:]:
        line_a.send(payload)
    for seq, payload in payloads:
        line_b.send(payload)
    finish(feed, venue, [line_a, line_b])


@case
def forced_repeat(feed):
    # Both lines lose more than a window, and line B loses 300 numbers more.
    # A's first packet after the loss and B's start in the same cycle, so
    # both are held beyond the window. The first forced loss lets A's message
    # fit but not B's, which forces a second one at once.
    venue = Venue(feed, 10, (6, 12))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 100, [line_a, line_b], per_packet=50)
    venue.packets(fm.WINDOW + 100, per_packet=100)
    venue.sizes = (8, 8)
    payloads = venue.packets(800, per_packet=100)
    line_b.cycle = line_a.cycle = max(line_a.cycle, line_b.cycle) + 30
    for seq, payload in payloads:
        line_a.send(payload)
    for seq, payload in payloads[3:]:
        line_b.send(payload)
    finish(feed, venue, [line_a, line_b])
    feed.server = {"mode": "never", "delay": 0, "per_packet": 0, "fraction": 0}


@case
def disable_mid_request_frame(feed):
    # The request port holds TREADY low, so the first request frame waits on
    # it, and the script disables the feed as soon as the frame is offered
    both_lost(feed, "late", delay=3000)
    feed.request_ready = ("window", 0, 1500)
    feed.settle = 2000
    feed.op("WAIT_REQUEST")
    write(feed, fm.CONTROL, fm.CONTROL_RECOVERY)
    feed.op("WAIT", 300)
    write(feed, fm.CONTROL, fm.CONTROL_ENABLE | fm.CONTROL_RECOVERY)
    feed.disable_at = 0


@case
def answer_burst_no_room(feed):
    # Both lines lose 200 numbers and the egress stalls after the request.
    # The server replays every number from the requested one on, so while the
    # window holds E its answers reach a window past E, wait at the recovery
    # head and fill the recovery input's buffer. The end of session follows
    # the egress's release, so that no buffer drops it.
    venue = Venue(feed, 2000, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 2000, [line_a, line_b], skew=(0, 11), per_packet=10,
           drop=lambda source, index: 5 <= index < 25)
    release = max(line_a.cycle, line_b.cycle) + 1000
    for line in (line_a, line_b):
        line.cycle = release + 500
    finish(feed, venue, [line_a, line_b])
    feed.server = {"mode": "replay", "delay": 1000, "per_packet": 4, "fraction": 100}
    feed.ab_wait = 100
    feed.egress = ("window", 2000, release)
    feed.backpressure = True


@case
def loss_progress(feed):
    # Both lines lose a packet and the server never answers. Each request
    # frame, first or repeated, is followed on both lines by a packet of new
    # numbers that arrives shortly before the next timeout, so H and the
    # window change in step with the retries while E stays. The loss must
    # still come within the stall bound. The seed moves the packets closer to
    # the timeouts, 16 cycles a step.
    venue = Venue(feed, 3000, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 100, [line_a, line_b], skew=(0, 5), per_packet=10,
           drop=lambda source, index: index == 6)
    period = feed.request_timeout // feed.time_step
    decision = max(line_a.cycle, line_b.cycle) + feed.ab_wait // feed.time_step
    packets = [venue.packets(10, per_packet=10)[0][1] for _ in range(feed.retry_limit + 1)]
    packets.append(venue.end()[1])
    for request, payload in enumerate(packets):
        last = request > feed.retry_limit
        for line in (line_a, line_b):
            frame = feed.add_frame(line.source, 0, fm.build_frame(payload, feed.networks[line.source]))
            frame.trigger = request - 1 if last else request
            frame.delay = period + 300 if last else period - 150 + 16 * (feed.seed % 8) + 5 * line.source
            frame.cycle = decision + frame.trigger * period + frame.delay
    feed.server = {"mode": "never", "delay": 0, "per_packet": 0, "fraction": 0}


@case
def end_beside_message(feed):
    # Line A's end-of-session packet and a packet of line B whose message
    # carries the end number, in frames of the same length. The seed moves
    # B's frame by one cycle a step around the cycle in which A's starts.
    # The content is the same for every seed.
    feed.rng = random.Random("end_beside_message")
    venue = Venue(feed, 100, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 200, [line_a, line_b], per_packet=10)
    start = max(line_a.cycle, line_b.cycle) + 200
    end_seq, end_payload = venue.end()
    line_a.cycle = start
    line_a.send(end_payload, fm.FrameShape(padding=8))
    line_b.cycle = start + feed.seed % 16 - 8
    feed.messages[end_seq] = fm.message_bytes(end_seq, 6)
    line_b.send(fm.packet(feed.session, end_seq, [feed.messages[end_seq]]))


# Line A runs on to 299 past a hole that both lines lost, and line B then
# ends the session at 250. The end number is H, so the hole must be
# recovered or declared lost, and 250 to 299 delivered, before the end beat.
def end_after_taken(feed):
    venue = Venue(feed, 100, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 100, [line_a, line_b], skew=(0, 5), per_packet=10)
    venue.packets(10, per_packet=10)
    stream(feed, venue, 90, [line_a], per_packet=10)
    end = fm.packet(feed.session, 250, [], count=fm.END_OF_SESSION)
    line_b.cycle = line_a.cycle + 300
    line_b.send(end)
    feed.end_number = 250

    # Keep the hole open until the end of session has been taken
    feed.ab_wait = 4000


@case
def end_after_taken_recovered(feed):
    end_after_taken(feed)


@case
def end_after_taken_lost(feed):
    end_after_taken(feed)
    feed.recovery_enable = False


@case
def both_lost_over_window(feed):
    venue = Venue(feed, 10, (6, 12))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 100, [line_a, line_b], per_packet=50)
    venue.packets(fm.WINDOW + 100, per_packet=100)
    stream(feed, venue, 700, [line_a, line_b], per_packet=100)
    finish(feed, venue, [line_a, line_b])
    feed.server = {"mode": "never", "delay": 0, "per_packet": 0, "fraction": 0}


@case
def start_far_behind(feed):
    venue = Venue(feed, 5000, (6, 20))
    for seq in range(100, 5000):
        venue.message(seq)
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    feed.start_seq = 100
    stream(feed, venue, 300, [line_a, line_b], skew=(0, 9), per_packet=30)
    finish(feed, venue, [line_a, line_b])
    feed.server = {"mode": "prompt", "delay": 20, "per_packet": 60, "fraction": 100}


@case
def tail_gap_heartbeat(feed):
    venue = Venue(feed, 70, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 100, [line_a, line_b], skew=(0, 5), per_packet=20)
    venue.packets(15, per_packet=15)
    beat = venue.heartbeat()[1]
    line_a.send(beat, gap=20)
    line_b.send(beat, gap=20)
    line_a.wait(3000)
    line_b.wait(3000)
    stream(feed, venue, 40, [line_a, line_b], per_packet=20)
    finish(feed, venue, [line_a, line_b])


@case
def end_with_gap(feed):
    venue = Venue(feed, 900, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 100, [line_a, line_b], per_packet=25, drop=lambda source, index: index == 3)
    finish(feed, venue, [line_a, line_b], gap=0)
    feed.server = {"mode": "never", "delay": 0, "per_packet": 0, "fraction": 0}


@case
def request_port_stuck(feed):
    both_lost(feed, "prompt")
    feed.request_ready = ("never", 0, 0)


@case
def disable_with_request(feed):
    both_lost(feed, "late", delay=3000)
    feed.settle = 2000
    middle = max(frame.cycle for frame in feed.frames) // 2
    feed.timed_writes = [(middle, fm.CONTROL, fm.CONTROL_RECOVERY, 0),
                         (middle + 300, fm.CONTROL, fm.CONTROL_ENABLE | fm.CONTROL_RECOVERY, 0)]
    feed.disable_at = middle

    # A stale answer arrives while the feed is disabled
    recovery = Line(feed, fm.INPUT_RECOVERY, middle + 100)
    recovery.send(fm.packet(feed.session, 2000, [fm.message_bytes(seq, 20) for seq in range(2000, 2005)]))
    feed.extra_rules = [("R_DROP_DISABLED", "eq", 1)]


@case
def timer_write_in_stall(feed):
    # Line A skips three numbers, so the feed stalls with AB_WAIT at 20,000 ns
    # and RETRY_LIMIT zero. Between 200 and 2,000 cycles into the stall the
    # testbench writes RETRY_LIMIT (the seed modulo 3), a REQUEST_TIMEOUT of
    # 500 to 1,500 ns and an AB_WAIT of 300 ns, AB_WAIT last. The stall has
    # then outlasted the new AB_WAIT, so the hole must be declared lost under
    # the new values alone, after their requests if RETRY_LIMIT is not zero.
    # The server never answers.
    feed.start_seq = 5000
    feed.ab_wait = 20000
    feed.retry_limit = 0
    venue = Venue(feed, feed.start_seq, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    stream(feed, venue, 5, [line_a], per_packet=5)
    venue.packets(3, per_packet=3)
    stream(feed, venue, 5, [line_a], per_packet=5, spacing=20)

    # Write the timers inside the stall
    stall = line_a.cycle + TAKEN_AFTER_FRAME
    at = stall + feed.rng.randint(200, 2000)
    timeout = 2 * feed.rng.randint(250, 750)
    feed.timed_writes = [(at, fm.RETRY_LIMIT, feed.seed % 3, fm.OKAY),
                         (at, fm.REQUEST_TIMEOUT, timeout, fm.OKAY),
                         (at, fm.AB_WAIT, 300, fm.OKAY)]
    feed.loss_after_write = fm.AB_WAIT
    feed.server = {"mode": "never", "delay": 0, "per_packet": 0, "fraction": 0}


# Egress backpressure
@case
def egress_random(feed):
    venue = Venue(feed, 1, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 1500, [line_a, line_b], skew=(0, 21))
    finish(feed, venue, [line_a, line_b])
    feed.egress = ("random", 40, 0)
    feed.backpressure = True


@case
def egress_stall(feed):
    venue = Venue(feed, 1, (6, 12))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 2500, [line_a, line_b], skew=(0, 21), per_packet=100)
    finish(feed, venue, [line_a, line_b])
    feed.egress = ("window", 100, 3000)
    feed.backpressure = True


@case
def beyond_window_stalled(feed):
    venue = Venue(feed, 40, (6, 12))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 50, [line_a, line_b], per_packet=50)
    venue.packets(30, per_packet=30)
    stream(feed, venue, 800, [line_a, line_b], per_packet=100)
    finish(feed, venue, [line_a, line_b])
    feed.egress = ("window", 60, 1500)
    feed.backpressure = True
    feed.server = {"mode": "never", "delay": 0, "per_packet": 0, "fraction": 0}


# Random impairment mixes
IMPAIRMENTS = ("mac", "length_short", "length_keep", "ethertype", "version", "header_checksum", "fragment",
               "protocol", "address", "port", "udp_length", "udp_checksum", "short", "session", "malformed",
               "duplicate", "vlan", "options", "no_checksum", "lose")


def impaired(feed, line, seq, payload, kind):
    """Send payload on a line with one impairment; False when the payload's numbers do not get through."""
    network = feed.networks[line.source]
    shape = fm.FrameShape
    if kind == "mac":
        line.send(payload, tuser=True)
    elif kind == "length_short":
        line.send(None, data=fm.build_frame(payload, network)[:52])
    elif kind == "length_keep":
        line.send(payload, keep_ok=False)
    elif kind == "ethertype":
        line.send(payload, shape(ethertype=0x86DD))
    elif kind == "version":
        line.send(payload, shape(version=6))
    elif kind == "header_checksum":
        line.send(payload, shape(bad_header_checksum=True))
    elif kind == "fragment":
        line.send(payload, shape(flags_fragment=0x2000))
    elif kind == "protocol":
        line.send(payload, shape(protocol=6))
    elif kind == "address":
        line.send(payload, shape(destination_address=network.destination_address ^ 0x100))
    elif kind == "port":
        line.send(payload, shape(destination_port=network.destination_port + 1))
    elif kind == "udp_length":
        line.send(payload, shape(udp_length_delta=2))
    elif kind == "udp_checksum":
        line.send(payload, shape(bad_udp_checksum=True))
    elif kind == "short":
        line.send(payload[:12])
    elif kind == "session":
        line.send(b"OTHERSESSN" + payload[10:])
    elif kind == "malformed":
        line.send(payload[:-3] if len(payload) > 40 else payload + b"\0\0\0")
    elif kind == "duplicate":
        line.send(payload)
        line.send(payload, gap=feed.rng.randint(0, 30))
        return True
    elif kind == "vlan":
        line.send(payload, shape(vlan=True))
        return True
    elif kind == "options":
        line.send(payload, shape(ip_options=feed.rng.randint(1, 10)))
        return True
    elif kind == "no_checksum":
        line.send(payload, shape(udp_checksum=False))
        return True
    return False


def random_mix(feed, rate):
    venue = Venue(feed, feed.rng.randint(1, 1 << 40), (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B, FIRST_CYCLE + feed.rng.randint(0, 60))
    payloads = venue.packets(900)
    for index, (seq, payload) in enumerate(payloads):
        for line in (line_a, line_b):
            if feed.rng.random() < rate:
                impaired(feed, line, seq, payload, feed.rng.choice(IMPAIRMENTS))
            else:
                line.send(payload, gap=feed.rng.choice((0, 0, 0, 2, 9)))

        # Send a heartbeat now and then, with the next number to come
        if feed.rng.random() < 0.05:
            following = payloads[index + 1][0] if index + 1 < len(payloads) else venue.next
            for line in (line_a, line_b):
                line.send(fm.packet(feed.session, following, [], count=fm.HEARTBEAT))
    finish(feed, venue, [line_a, line_b])
    feed.request_timeout = 8000


@case
def random_mix_light(feed):
    random_mix(feed, 0.08)


@case
def random_mix_heavy(feed):
    random_mix(feed, 0.3)


@case
def random_mix_no_session_check(feed):
    feed.session_check = False
    random_mix(feed, 0.15)


# Packets whose frames take a given size
FRAME_OVERHEAD = 14 + 20 + 8 + fm.PACKET_HEADER


def sized_packet(feed, venue, frame_bytes):
    """Payload of one packet with the next numbers, filling a frame of exactly frame_bytes."""
    remaining = frame_bytes - FRAME_OVERHEAD
    messages = []

    # Fill some packets with the shortest messages, near one message a beat
    longest = fm.MIN_MESSAGE + 2 if feed.rng.random() < 0.3 else fm.MAX_MESSAGE
    while remaining >= 8:
        if remaining <= 2 + fm.MAX_MESSAGE:
            length = remaining - 2
        else:
            length = feed.rng.randint(fm.MIN_MESSAGE, min(longest, remaining - 2 - 8))
        seq = venue.next + len(messages)
        feed.messages[seq] = fm.message_bytes(seq, length)
        messages.append(feed.messages[seq])
        remaining -= 2 + length
    seq = venue.next
    venue.next += len(messages)
    return seq, fm.packet(feed.session, seq, messages)


def frame_size(feed):
    """Frame sizes from the smallest that carries a message to the largest."""
    pick = feed.rng.random()
    if pick < 0.15:
        return FRAME_OVERHEAD + 8
    if pick < 0.35:
        return fm.MAX_FRAME
    return feed.rng.randint(FRAME_OVERHEAD + 8, fm.MAX_FRAME)


def mixed_stream(feed, venue, total, lines, skew=(0, 0), spacing=None):
    """Frames of mixed sizes with the same content on every line, back to back unless spaced."""
    for number, line in enumerate(lines):
        line.wait(skew[number])
    sent = 0
    while sent < total:
        seq, payload = sized_packet(feed, venue, frame_size(feed))
        sent += venue.next - seq
        for line in lines:
            frame = line.send(payload)
            if spacing is not None:
                line.wait(spacing(frame))
        # Send a heartbeat padded to 64 bytes now and then
        if feed.rng.random() < 0.02:
            for line in lines:
                line.send(fm.packet(feed.session, venue.next, [], count=fm.HEARTBEAT), fm.FrameShape(padding=2))


# Rate and latency
@case
def throughput(feed):
    venue = Venue(feed, 1)
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    mixed_stream(feed, venue, 200000, [line_a, line_b], skew=(0, 150))
    finish(feed, venue, [line_a, line_b])
    feed.clean = True
    feed.throughput = True


@case
def backlog_drain(feed):
    venue = Venue(feed, 1, (6, 24))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 400, [line_a, line_b], skew=(0, 9))
    finish(feed, venue, [line_a, line_b], gap=10)
    last = max([frame.cycle + frame.beats for frame in feed.frames] or [0])
    feed.backlog_release = last + 300
    feed.egress = ("window", 30, feed.backlog_release)
    feed.window_peak = (400 - fm.EGRESS_DEPTH - 12, 400)


def latency_case(feed, lines, skew):
    venue = Venue(feed, 1)
    rows = [Line(feed, source) for source in lines]
    mixed_stream(feed, venue, 2500, rows, skew=skew, spacing=lambda frame: frame.beats + 60)
    finish(feed, venue, rows)
    feed.clean = True
    feed.latency_goal = 24


@case
def latency_a(feed):
    latency_case(feed, [fm.INPUT_A], (0,))


@case
def latency_ab(feed):
    latency_case(feed, [fm.INPUT_A, fm.INPUT_B], (0, 3))


@case
def latency_ba(feed):
    latency_case(feed, [fm.INPUT_A, fm.INPUT_B], (5, 0))


@case
def latency_shapes(feed):
    # Frames of mixed sizes and shapes (VLAN tag, IPv4 options up to 40
    # bytes, Ethernet padding, no UDP checksum), spaced as in latency_a, on
    # line A on odd seeds and line B on even ones
    venue = Venue(feed, 1)
    line = Line(feed, fm.INPUT_A if feed.seed % 2 else fm.INPUT_B)
    sent = 0
    while sent < 2500:
        shape = random_shape(feed)
        size = max(FRAME_OVERHEAD + 8, frame_size(feed) - 4 * shape.ip_options - shape.padding)
        seq, payload = sized_packet(feed, venue, size)
        sent += venue.next - seq
        frame = line.send(payload, shape)
        line.wait(frame.beats + 60)
    finish(feed, venue, [line])
    feed.clean = True
    feed.latency_goal = 24


@case
def latency_back_to_back(feed):
    # Frames of one message each, 6 to 64 bytes and of mixed shapes, sent back
    # to back on both lines 3 cycles apart, so each frame's message is the
    # only one that its frame adds to the egress queue
    venue = Venue(feed, 1, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    line_b.wait(3)
    for _ in range(1500):
        shape = random_shape(feed)
        seq, payload = venue.packets(1, per_packet=1)[0]
        line_a.send(payload, shape)
        line_b.send(payload, shape)
    finish(feed, venue, [line_a, line_b])
    feed.clean = True
    feed.latency_goal = 24


def random_shape(feed):
    """A good frame's shape: plain on most frames, else a VLAN tag, IPv4 options, padding or no UDP checksum."""
    pick = feed.rng.random()
    if pick < 0.4:
        return fm.FrameShape()
    if pick < 0.55:
        return fm.FrameShape(vlan=True)
    if pick < 0.75:
        return fm.FrameShape(ip_options=feed.rng.randint(1, 10))
    if pick < 0.85:
        return fm.FrameShape(padding=feed.rng.randint(1, 20))
    if pick < 0.95:
        return fm.FrameShape(udp_checksum=False)
    return fm.FrameShape(vlan=True, ip_options=10, udp_checksum=False)


# Every message length at every byte offset of the input word
MESSAGE_LENGTHS = range(fm.MIN_MESSAGE, fm.MAX_MESSAGE + 1)

# Byte offset in a frame without a VLAN tag of the first message's first byte
FIRST_MESSAGE_BYTE = FRAME_OVERHEAD + 2

# Cycles that each line waits after a packet slot that both lines lose, so
# that its request and answer are done before the next hole opens
RECOVERY_SPACING = 700


def placements(layout, first_byte):
    """(length, byte offset in the word) of every message of a packet layout, a list of length lists."""
    placed = set()
    for lengths in layout:
        offset = first_byte
        for length in lengths:
            placed.add((length, offset % 8))
            offset += length + 2
    return placed


def covering_layout(feed, first_byte):
    """Message lengths of packets that together place every length at every byte offset of a word."""
    needed = {(length, offset) for length in MESSAGE_LENGTHS for offset in range(8)}
    layout = []
    lengths = []
    used = 0
    offset = first_byte % 8
    while needed:
        # Prefer a length still needed here whose next offset has the most left to place
        here = [length for length in MESSAGE_LENGTHS if (length, offset) in needed] or list(MESSAGE_LENGTHS)
        room = [length for length in here if used + 2 + length <= MAX_BODY]
        if not room:
            layout.append(lengths)
            lengths = []
            used = 0
            offset = first_byte % 8
            continue
        ahead = {length: sum((other, (offset + length + 2) % 8) in needed for other in MESSAGE_LENGTHS)
                 for length in room}
        best = max(ahead.values())
        length = feed.rng.choice([length for length in room if ahead[length] == best])
        needed.discard((length, offset))
        lengths.append(length)
        used += 2 + length
        offset = (offset + length + 2) % 8
    layout.append(lengths)
    assert placements(layout, first_byte) == {(length, offset) for length in MESSAGE_LENGTHS
                                               for offset in range(8)}, "layout misses a placement"
    return layout


def layout_packets(feed, venue, layout):
    """Payloads of packets with the given message lengths and the next numbers."""
    payloads = []
    for lengths in layout:
        first = venue.next
        messages = []
        for length in lengths:
            feed.messages[venue.next] = fm.message_bytes(venue.next, length)
            messages.append(feed.messages[venue.next])
            venue.next += 1
        payloads.append((first, fm.packet(feed.session, first, messages)))
    return payloads


def align_lines(lines):
    cycle = max(line.cycle for line in lines)
    for line in lines:
        line.cycle = cycle


@case
def message_alignment(feed):
    # Each message length from 6 to 64 bytes starts at each of the 8 byte
    # offsets of an input word, in packets of several messages: on line A
    # alone, on line B alone with a VLAN tag, and in two rounds with the same
    # layout in which both lines lose every other packet, the even ones in
    # the first round and the odd ones in the second. The lost packets come
    # back on the recovery input, each answered whole with the layout of the
    # venue's packet, and the packets between them pass through the window.
    # Every length also goes alone in a packet on each line.
    venue = Venue(feed, 1 << 33, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    lines = [line_a, line_b]
    vlan = fm.FrameShape(vlan=True)

    # Line A alone, then line B alone
    for seq, payload in layout_packets(feed, venue, covering_layout(feed, FIRST_MESSAGE_BYTE)):
        line_a.send(payload)
    align_lines(lines)
    for seq, payload in layout_packets(feed, venue, covering_layout(feed, FIRST_MESSAGE_BYTE + fm.VLAN_TAG)):
        line_b.send(payload, vlan)
    align_lines(lines)

    # One message a packet
    for length in MESSAGE_LENGTHS:
        for line, shape in ((line_a, vlan if length % 2 else None), (line_b, None if length % 2 else vlan)):
            venue.sizes = (length, length)
            line.send(venue.packets(1, per_packet=1)[0][1], shape)
            align_lines(lines)

    # Both lines lose every other packet, which the server sends back
    layout = covering_layout(feed, FIRST_MESSAGE_BYTE)
    lost = []
    for parity in (0, 1):
        for index, (seq, payload) in enumerate(layout_packets(feed, venue, layout)):
            if index % 2 == parity:
                lost.append((seq, len(layout[index])))
                for line in lines:
                    line.wait(RECOVERY_SPACING)
                continue
            line_a.send(payload)
            line_b.send(payload, gap=5)
            align_lines(lines)
    for line in lines:
        line.wait(RECOVERY_SPACING)
    finish(feed, venue, lines)

    feed.server = {"mode": "prompt", "delay": 20, "per_packet": 200, "fraction": 100}
    feed.flags["WHOLE_ANSWERS"] = " ".join(f"{seq:x}:{count:x}" for seq, count in lost)
    feed.extra_rules = [("LOST", "eq", 0), ("RECOVERED", "eq", sum(count for _, count in lost))]


# Registers at the top level
def read(feed, address, value, mask=0xFFFFFFFF, response=fm.OKAY, tag="-", cycle=-1):
    feed.op("READ", address, value, mask, response, tag=tag, cycle=cycle)


def write(feed, address, data, strobe=0xF, response=fm.OKAY, cycle=-1):
    feed.op("WRITE", address, data, strobe, response, cycle=cycle)


def every_counter():
    names = [(f"{fm.INPUTS[source]}_{name}", fm.input_counter_address(source, name))
             for source in range(3) for name in fm.INPUT_COUNTERS]
    return names + [(name, fm.feed_counter_address(name)) for name in fm.FEED_COUNTERS]


FILTER_REGISTERS = [(fm.FILTER_BASE + 16 * index + offset, mask) for index in range(3)
                    for offset, mask in ((0, 0xFFFFFFFF), (4, 0xFFFF))]
TEMPLATE_REGISTERS = [(fm.TEMPLATE_BASE + offset, mask) for offset, mask in
                      ((0x00, 0xFFFFFFFF), (0x04, 0xFFFF), (0x08, 0xFFFFFFFF), (0x0C, 0xFFFF), (0x10, 0xFFFFFFFF),
                       (0x14, 0xFFFFFFFF), (0x18, 0xFFFFFFFF), (0x1C, 0xFFFF))]
REFUSED_REGISTERS = [(fm.START_SEQ_LO, 0xFFFFFFFF), (fm.START_SEQ_HI, 0xFFFFFFFF), (fm.SESSION_0, 0xFFFFFFFF),
                     (fm.SESSION_1, 0xFFFFFFFF), (fm.SESSION_2, 0x1FFFF)] + FILTER_REGISTERS + TEMPLATE_REGISTERS
OPEN_REGISTERS = [(fm.INTERRUPT_MASK, 0x1F), (fm.AB_WAIT, 0xFFFFFFFF), (fm.REQUEST_TIMEOUT, 0xFFFFFFFF),
                  (fm.RETRY_LIMIT, 0xFF), (fm.LINE_TIMEOUT, 0xFFFFFFFF)]
UNMAPPED = (0x01C, 0x03C, 0x054, 0x05C, 0x06C, 0x078, 0x088, 0x08C, 0x098, 0x0A8, 0x0B0, 0x0FC, 0x120, 0x200,
            0x3FC, 0x4B8, 0x4FC, 0x5B8, 0x6B8, 0x740, 0x7FC, 0xFFC)
READ_ONLY = (fm.ID, fm.PARAMETERS, fm.STATUS, fm.EXPECTED_LO, fm.EXPECTED_HI, fm.HIGHEST_LO, fm.HIGHEST_HI,
             fm.WINDOW_PEAK, 0x400, 0x404, 0x5A0, 0x6B4, 0x700, 0x73C)
ANY_RESPONSE = 0xF


def strobe_merge(old, data, strobe):
    for byte in range(4):
        if strobe >> byte & 1:
            old = old & ~(0xFF << 8 * byte) | data & 0xFF << 8 * byte
    return old


@case
def registers(feed):
    feed.setup = False
    feed.done_script = True
    feed.status_check = False

    # Reset values
    resets = [(fm.ID, fm.BLOCK_ID), (fm.PARAMETERS, fm.PARAMETERS_VALUE), (fm.CONTROL, fm.CONTROL_RECOVERY),
              (fm.STATUS, 0), (fm.INTERRUPT_STATUS, 0), (fm.INTERRUPT_MASK, 0), (fm.START_SEQ_LO, 0),
              (fm.START_SEQ_HI, 0), (fm.EXPECTED_LO, 0), (fm.EXPECTED_HI, 0), (fm.HIGHEST_LO, 0),
              (fm.HIGHEST_HI, 0), (fm.WINDOW_PEAK, 0), (fm.AB_WAIT, 10000), (fm.REQUEST_TIMEOUT, 1000000),
              (fm.RETRY_LIMIT, 3), (fm.MAX_REQUEST, fm.WINDOW), (fm.LINE_TIMEOUT, 1000000), (fm.SESSION_0, 0),
              (fm.SESSION_1, 0), (fm.SESSION_2, 0)]
    resets += [(address, 0) for address, _ in FILTER_REGISTERS + TEMPLATE_REGISTERS]
    for address, value in resets:
        read(feed, address, value, tag="reset")
    for name, address in every_counter():
        read(feed, address, 0, tag="reset")
        read(feed, address + 4, 0, tag="reset")
    read(feed, fm.COUNTER_CLEAR, 0, response=ANY_RESPONSE, tag="write_only")

    # Read-write registers, whole and byte by byte
    for address, mask in REFUSED_REGISTERS + OPEN_REGISTERS:
        write(feed, address, 0xFFFFFFFF)
        read(feed, address, mask, tag="ones")
        write(feed, address, 0)
        read(feed, address, 0, tag="zeros")
        value = 0
        for byte in range(4):
            pattern = 0x5AC3A5 << byte | 0x81000000 >> byte
            value = strobe_merge(value, pattern, 1 << byte)
            write(feed, address, pattern, strobe=1 << byte)
            read(feed, address, value & mask, tag="strobe")
        write(feed, address, 0x3C5A9600 ^ address * 0x01010101, strobe=0)
        read(feed, address, value & mask, tag="no_strobe")
    read(feed, fm.INTERRUPT_STATUS, 0, tag="no_refusal")

    # CONTROL and MAX_REQUEST
    write(feed, fm.CONTROL, 0)
    read(feed, fm.CONTROL, 0)
    write(feed, fm.CONTROL, 0xFFFFFFFC)
    read(feed, fm.CONTROL, 0, tag="control_upper")
    write(feed, fm.CONTROL, fm.CONTROL_RECOVERY)
    read(feed, fm.CONTROL, fm.CONTROL_RECOVERY)
    kept = fm.WINDOW
    for value, response in ((1, fm.OKAY), (fm.WINDOW, fm.OKAY), (0, fm.SLVERR), (fm.WINDOW + 1, fm.SLVERR),
                            (0xFFFF, fm.SLVERR), (77, fm.OKAY)):
        write(feed, fm.MAX_REQUEST, value, response=response)
        kept = value if response == fm.OKAY else kept
        read(feed, fm.MAX_REQUEST, kept, tag="max_request")
        if response == fm.SLVERR:
            read(feed, fm.INTERRUPT_STATUS, 0x10, tag="max_request_refused")
            write(feed, fm.INTERRUPT_STATUS, 0x10)
            read(feed, fm.INTERRUPT_STATUS, 0)

    # MAX_REQUEST range is checked on the value after the strobes merge
    write(feed, fm.MAX_REQUEST, 0x200)
    write(feed, fm.MAX_REQUEST, 0x00000001, strobe=0x1, response=fm.SLVERR)
    read(feed, fm.MAX_REQUEST, 0x200, tag="max_request_merged")
    write(feed, fm.MAX_REQUEST, 0x00000100, strobe=0x2)
    read(feed, fm.MAX_REQUEST, 0x100, tag="max_request_merged")
    write(feed, fm.INTERRUPT_STATUS, 0x1F)

    # Address bits 1 and 0 are ignored
    for low in (1, 2, 3):
        read(feed, fm.ID | low, fm.BLOCK_ID, tag="low_bits")
    write(feed, fm.AB_WAIT | 3, 0x00012345)
    read(feed, fm.AB_WAIT, 0x00012345, tag="low_bits")

    # Unmapped addresses and read-only registers
    for address in UNMAPPED:
        read(feed, address, 0, response=fm.SLVERR, tag="unmapped")
        write(feed, address, 0xFFFFFFFF, response=fm.SLVERR)
    for address in READ_ONLY:
        write(feed, address, 0xFFFFFFFF, response=fm.SLVERR)
    read(feed, fm.ID, fm.BLOCK_ID, tag="read_only")
    read(feed, fm.PARAMETERS, fm.PARAMETERS_VALUE, tag="read_only")
    read(feed, fm.STATUS, 0, tag="read_only")
    read(feed, fm.EXPECTED_LO, 0, tag="read_only")
    read(feed, 0x400, 0, tag="read_only")
    read(feed, 0x700, 0, tag="read_only")
    read(feed, fm.INTERRUPT_STATUS, 0, tag="no_refusal")
    read(feed, fm.AB_WAIT, 0x00012345, tag="unmapped_no_effect")

    # Enable with a START_SEQ past 32 bits
    start = 0x00000123456789AB
    write(feed, fm.START_SEQ_LO, start & 0xFFFFFFFF)
    write(feed, fm.START_SEQ_HI, start >> 32)
    for address, mask in REFUSED_REGISTERS[2:]:
        write(feed, address, 0x11111111 * (1 + address % 7) & mask)
    write(feed, fm.CONTROL, fm.CONTROL_ENABLE)
    read(feed, fm.STATUS, 0x3, mask=0x31F, tag="started")
    read(feed, fm.EXPECTED_LO, start & 0xFFFFFFFF, tag="capture")
    read(feed, fm.EXPECTED_HI, start >> 32, tag="capture")
    read(feed, fm.HIGHEST_LO, start & 0xFFFFFFFF, tag="capture")
    read(feed, fm.HIGHEST_HI, start >> 32, tag="capture")

    # One capture register behind every high word
    read(feed, fm.EXPECTED_LO, start & 0xFFFFFFFF, tag="capture")
    read(feed, fm.STATUS, 0x3, mask=0x31F)
    read(feed, 0x704, start >> 32, tag="capture_shared")
    read(feed, 0x400, 0, tag="capture")
    read(feed, fm.HIGHEST_HI, 0, tag="capture_shared")
    read(feed, fm.HIGHEST_LO, start & 0xFFFFFFFF, tag="capture")
    write(feed, fm.COUNTER_CLEAR, 1)
    read(feed, fm.EXPECTED_HI, start >> 32, tag="capture_kept_by_clear")

    # Writes refused while enabled
    write(feed, fm.INTERRUPT_MASK, 0x10)
    feed.op("IRQ", 0)
    for address, mask in REFUSED_REGISTERS:
        kept = start & 0xFFFFFFFF if address == fm.START_SEQ_LO else start >> 32 if address == fm.START_SEQ_HI \
            else 0x11111111 * (1 + address % 7) & mask
        write(feed, address, 0xFFFFFFFF, response=fm.SLVERR)
        read(feed, address, kept, tag="refused_kept")
        read(feed, fm.INTERRUPT_STATUS, 0x10, tag="refused_sets")
        feed.op("IRQ", 1)
        write(feed, fm.INTERRUPT_STATUS, 0x10)
        read(feed, fm.INTERRUPT_STATUS, 0, tag="refused_w1c")
        feed.op("IRQ", 0)

    # Writes that stay open while enabled
    for address, mask in OPEN_REGISTERS[1:]:
        write(feed, address, 0x0000002A)
        read(feed, address, 0x2A & mask, tag="open_while_enabled")
    write(feed, fm.MAX_REQUEST, 0, response=fm.SLVERR)
    write(feed, fm.MAX_REQUEST, 300)
    read(feed, fm.MAX_REQUEST, 300, tag="max_request_enabled")
    read(feed, fm.INTERRUPT_STATUS, 0x10, tag="refused_sets")
    write(feed, fm.INTERRUPT_STATUS, 0x10)

    # Disable clears E and H, and the writes are taken again
    write(feed, fm.CONTROL, 0)
    read(feed, fm.STATUS, 0, mask=0x1F, tag="disabled")
    read(feed, fm.EXPECTED_LO, 0, tag="disabled_clears")
    read(feed, fm.HIGHEST_LO, 0, tag="disabled_clears")
    write(feed, fm.START_SEQ_LO, 0x55)
    read(feed, fm.START_SEQ_LO, 0x55)
    read(feed, fm.INTERRUPT_STATUS, 0, tag="no_refusal")
    feed.op("IRQ", 0)


# Interrupt sources
@case
def interrupts(feed):
    venue = Venue(feed, 10, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 200, [line_a, line_b], skew=(0, 6), per_packet=10,
           drop=lambda source, index: index == 7)
    finish(feed, venue, [line_a, line_b])
    feed.recovery_enable = False
    feed.line_timeout = 4000
    feed.status_check = False
    feed.settle = 100
    read(feed, fm.INTERRUPT_STATUS, 0, tag="quiet", cycle=10)
    feed.op("POLL", fm.STATUS, 0x300, 0x300, 4000)
    feed.op("WAIT_DONE")
    feed.op("POLL", fm.INTERRUPT_STATUS, 0x1F, 0x0F, 20000)
    read(feed, fm.STATUS, 0x7, mask=0x31F, tag="lines_down")
    feed.op("IRQ", 0)
    remaining = 0x0F
    for bit in range(4):
        write(feed, fm.INTERRUPT_MASK, 1 << bit)
        feed.op("IRQ", 1)
        write(feed, fm.INTERRUPT_STATUS, 1 << bit, strobe=0)
        read(feed, fm.INTERRUPT_STATUS, remaining, tag="w1c_no_strobe")
        feed.op("IRQ", 1)
        write(feed, fm.INTERRUPT_STATUS, 1 << bit)
        remaining &= ~(1 << bit)
        read(feed, fm.INTERRUPT_STATUS, remaining, tag="w1c")
        feed.op("IRQ", 0)
        if remaining:
            write(feed, fm.INTERRUPT_MASK, remaining)
            feed.op("IRQ", 1)
            write(feed, fm.INTERRUPT_MASK, 0)
            feed.op("IRQ", 0)
    write(feed, fm.INTERRUPT_MASK, 0x10)
    write(feed, fm.SESSION_0, 0, response=fm.SLVERR)
    read(feed, fm.INTERRUPT_STATUS, 0x10, tag="refused_sets")
    feed.op("IRQ", 1)
    write(feed, fm.INTERRUPT_MASK, 0x0F)
    feed.op("IRQ", 0)
    write(feed, fm.INTERRUPT_MASK, 0x1F)
    feed.op("IRQ", 1)
    write(feed, fm.INTERRUPT_STATUS, 0x1F)
    read(feed, fm.INTERRUPT_STATUS, 0, tag="w1c")
    feed.op("IRQ", 0)


@case
def w1c_race(feed):
    # A jump past the window makes a burst of forced gap beats, and a W1C of
    # GAP_LOST lands in it, the seed moving the write by 2 cycles a step
    venue = Venue(feed, 1, (6, 20))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 60, [line_a, line_b], skew=(0, 4), per_packet=20)
    jump = venue.next + 4 * fm.MAX_GAP + 100
    venue.next = jump + fm.WINDOW - 1
    seq, payload = venue.packets(1, per_packet=1)[0]
    held = line_a.send(payload, gap=30)
    line_b.send(payload, gap=30)
    venue.next = jump
    stream(feed, venue, fm.WINDOW + 40, [line_a, line_b], per_packet=20)
    finish(feed, venue, [line_a, line_b])
    feed.recovery_enable = False
    feed.ab_wait = 1000000
    feed.status_check = False
    # The forced loss stops half a window below the held message
    stop = seq - fm.HALF_WINDOW + 1
    feed.forced_lost = [(jump, stop)]
    feed.extra_rules = [("FORCED", "eq", -(-(stop - 61) // fm.MAX_GAP))]
    write(feed, fm.INTERRUPT_MASK, 0x04, cycle=5)
    write(feed, fm.INTERRUPT_STATUS, 0x04, cycle=held.cycle + held.beats + 4 + 2 * (feed.seed % 16))
    feed.op("WAIT_DONE")
    feed.op("WAIT", 50)
    read(feed, fm.INTERRUPT_STATUS, 0, mask=0, tag="race_gap")


@case
def w1c_line_race(feed):
    # Line A goes down twice. A lone W1C after the first event measures the
    # control port's delay to irq, and a second W1C lands near the second
    # event, the seed moving it by one cycle a step.
    venue = Venue(feed, 1, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    timeout = 200
    feed.line_timeout = timeout * feed.time_step
    stream(feed, venue, 20, [line_a], per_packet=10)
    first = feed.frames[-1]
    line_a.wait(timeout + 300)
    stream(feed, venue, 10, [line_a], per_packet=10)
    second = feed.frames[-1]
    feed.status_check = False
    feed.flags["LINE_RACE"] = f"{first.index} {second.index} {timeout}"
    write(feed, fm.INTERRUPT_MASK, 0x01, cycle=5)
    write(feed, fm.INTERRUPT_STATUS, 0x01, cycle=first.cycle + first.beats + timeout + 100)
    write(feed, fm.INTERRUPT_STATUS, 0x01, cycle=second.cycle + second.beats + timeout + feed.seed % 16 - 10)
    feed.op("WAIT", 100)
    read(feed, fm.INTERRUPT_STATUS, 0, mask=0, tag="line_race")


# Counters after impairment mixes, and COUNTER_CLEAR
def clear_check(feed):
    feed.op("WAIT_DONE")
    feed.op("WAIT", feed.settle)
    feed.op("COUNTERS", tag="before")
    write(feed, fm.COUNTER_CLEAR, 1, strobe=0xE)
    feed.op("COUNTERS", tag="kept")
    write(feed, fm.COUNTER_CLEAR, 1)
    feed.op("COUNTERS", tag="cleared")
    read(feed, fm.WINDOW_PEAK, 0, tag="cleared")


@case
def clear_race(feed):
    # COUNTER_CLEAR lands near the end of a frame, the seed moving it by one
    # cycle a step, so the frame is counted whole or not at all
    venue = Venue(feed, 1, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    stream(feed, venue, 30, [line_a], per_packet=10)
    line_a.wait(200)
    stream(feed, venue, 10, [line_a], per_packet=10)
    frame = feed.frames[-1]
    feed.status_check = False
    feed.flags["CLEAR_RACE"] = str(frame.index)
    write(feed, fm.COUNTER_CLEAR, 1, cycle=frame.cycle + frame.beats + feed.seed % 16 - 10)
    feed.op("WAIT", 200)
    feed.op("COUNTERS", tag="after_clear")


@case
def counters_light(feed):
    random_mix(feed, 0.08)
    clear_check(feed)


@case
def counters_heavy(feed):
    random_mix(feed, 0.3)
    clear_check(feed)


@case
def counters_clean(feed):
    ab_skew(feed)
    clear_check(feed)


# Resets in traffic
def reset_case(feed, at, length=8):
    """Reset at run cycle at, then a second phase of traffic that must be delivered from a fresh start."""
    feed.op("RESET", length, fm.AB_WAIT, 0x1234, cycle=at)
    feed.split = "reset"
    feed.phase = 1

    # Frames that would start after the reset are never sent
    feed.frames = [frame for frame in feed.frames if frame.cycle <= at]
    for index, frame in enumerate(feed.frames):
        frame.index = index


def second_phase(feed, venue, start, total=300):
    line_a = Line(feed, fm.INPUT_A, start)
    line_b = Line(feed, fm.INPUT_B, start)
    stream(feed, venue, total, [line_a, line_b], skew=(0, 9))
    finish(feed, venue, [line_a, line_b])


@case
def reset_mid_frame(feed):
    venue = Venue(feed, 1, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 600, [line_a, line_b], skew=(0, 40))

    # Reset while A is inside a frame that outlasts it and B's frame ends inside it
    length = 8
    at = None
    for frame in feed.frames:
        if frame.source != fm.INPUT_B or frame.cycle < 300:
            continue
        moment = frame.cycle + frame.beats - 6
        covering = [other for other in feed.frames if other.source == fm.INPUT_A
                    and other.cycle < moment and other.cycle + other.beats > moment + length + 12]
        if covering and frame.cycle < moment:
            at = moment
            break
    assert at is not None, "no reset point"
    recovery = Line(feed, fm.INPUT_RECOVERY, at - 6)
    recovery.send(fm.packet(feed.session, 1, [fm.message_bytes(1, 64)] * 5))
    reset_case(feed, at, length)
    second_phase(feed, venue, at + 400)


@case
def reset_request_outstanding(feed):
    venue = Venue(feed, 2000, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 400, [line_a, line_b], skew=(0, 11), per_packet=10,
           drop=lambda source, index: index == 5)
    feed.server = {"mode": "never", "delay": 0, "per_packet": 0, "fraction": 0}
    feed.request_ready = ("random", 60, 0)
    feed.op("POLL", fm.STATUS, 0x10, 0x10, 20000)
    feed.op("WAIT", 3)
    feed.op("RESET", 3, fm.INTERRUPT_MASK, 0x1F)
    feed.split = "reset"
    feed.phase = 1
    second_phase(feed, venue, 6000)


@case
def reset_egress_full(feed):
    venue = Venue(feed, 1, (6, 24))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 500, [line_a, line_b], skew=(0, 5))
    at = 1500
    feed.egress = ("window", 50, at + 10)
    reset_case(feed, at, 1)
    second_phase(feed, venue, at + 400)


# Resets in the cycle an egress beat is formed or offered
def restart_after_reset(feed, venue, at, length):
    """Reset at run cycle at, check that nothing of the run before it is left, then send a new session.

    The write in the first cycle after the reset unmasks every interrupt, so a
    status bit left over from before the reset would raise irq.
    """
    feed.op("RESET", length, fm.INTERRUPT_MASK, 0x1F, cycle=at)
    feed.split = "reset"
    feed.phase = 1
    feed.frames = [frame for frame in feed.frames if frame.cycle <= at]
    for index, frame in enumerate(feed.frames):
        frame.index = index

    # Read the block before the new session's first frame
    feed.op("IRQ", 0)
    read(feed, fm.INTERRUPT_STATUS, 0, tag="after_reset")
    read(feed, fm.STATUS, 0x1, mask=0x1F, tag="after_reset")
    read(feed, fm.EXPECTED_LO, 0, tag="after_reset")
    read(feed, fm.HIGHEST_LO, 0, tag="after_reset")
    read(feed, fm.WINDOW_PEAK, 0, tag="after_reset")
    feed.op("COUNTERS", tag="after_reset")
    feed.flags["AFTER_RESET"] = "1"
    second_phase(feed, venue, at + RESTART_AFTER)
    feed.clean = True


def reset_sweep(feed):
    """Cycles from the estimate to the reset, the reset's length, and whether a port is held.

    Seeds 0 to 31 reset for one cycle with the ports ready, 32 to 63 with a
    port held, and 64 to 127 do the same with a reset of two cycles.
    """
    return feed.seed % 32 - 16, 1 + feed.seed // 64 % 2, feed.seed // 32 % 2 == 1


@case
def reset_at_message(feed):
    # Lines A and B carry 6-byte messages, one to a word, so the drain forms
    # and offers a message beat in nearly every cycle. The seed moves the
    # reset one cycle a step. From seed 32 on, the egress is held from
    # RESET_HOLD_LEAD cycles before the earliest reset, so the reset lands
    # while the egress FIFO fills behind a held beat and once it is full.
    feed.rng = random.Random("reset_at_message")
    venue = Venue(feed, 20000, (6, 6))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 1500, [line_a, line_b], skew=(0, 9), per_packet=182)
    offset, length, held = reset_sweep(feed)
    at = RESET_MESSAGE_AT + offset
    if held:
        feed.egress = ("window", RESET_MESSAGE_AT - 16 - RESET_HOLD_LEAD, at + 50)
    restart_after_reset(feed, venue, at, length)


def hole_then_reset(feed, recovery):
    """Twelve packets of which both lines lose the sixth; the venue, and the end of line A's frame after the hole."""
    feed.rng = random.Random(feed.name)
    venue = Venue(feed, 7000, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B, FIRST_CYCLE + 5)
    payloads = venue.packets(120, per_packet=10)
    ends = lose_on_both(feed, [line_a, line_b], payloads, {5})
    feed.recovery_enable = recovery
    return venue, ends[6]


@case
def reset_at_gap(feed):
    # Recovery is off, so the hole is declared lost AB_WAIT into the stall,
    # while the window holds the numbers after it. The seed moves the reset
    # one cycle a step across the loss decision and the gap beat, with the
    # egress held from RESET_HOLD_LEAD cycles before the earliest reset from
    # seed 32 on. AB_WAIT lets every line frame end before the loss.
    venue, reveal_end = hole_then_reset(feed, recovery=False)
    feed.ab_wait = 2000
    offset, length, held = reset_sweep(feed)
    estimate = reveal_end + feed.ab_wait // feed.time_step + RESET_GAP_OFFSET
    at = estimate + offset
    if held:
        feed.egress = ("window", estimate - 16 - RESET_HOLD_LEAD, at + 50)
    restart_after_reset(feed, venue, at, length)


@case
def reset_at_request(feed):
    # Recovery is on and the server never answers. The seed moves the reset
    # one cycle a step from before the request decision to the end of the
    # request frame, with the window holding the numbers after the hole. From
    # seed 32 on, the request port holds TREADY low instead of the egress,
    # which has nothing to offer in a stall, so the frame's first beat waits.
    venue, reveal_end = hole_then_reset(feed, recovery=True)
    feed.server = {"mode": "never", "delay": 0, "per_packet": 0, "fraction": 0}
    offset, length, held = reset_sweep(feed)
    estimate = reveal_end + feed.ab_wait // feed.time_step + RESET_REQUEST_OFFSET
    at = estimate + offset
    if held:
        feed.request_ready = ("window", estimate - 16 - RESET_HOLD_LEAD, at + 50)
    restart_after_reset(feed, venue, at, length)


@case
def reset_at_end(feed):
    # The session ends in order and the seed moves the reset one cycle a step
    # across the end-of-session beat, with the egress held from
    # RESET_HOLD_LEAD cycles before the earliest reset from seed 32 on. The
    # end of session follows the last messages by 200 cycles, so that the
    # held beat is the end-of-session beat.
    feed.rng = random.Random("reset_at_end")
    venue = Venue(feed, 9000, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 100, [line_a, line_b], skew=(0, 5), per_packet=10)
    finish(feed, venue, [line_a, line_b], gap=200)
    end_frame = next(frame for frame in feed.frames[::-1] if frame.source == fm.INPUT_A)
    offset, length, held = reset_sweep(feed)
    estimate = end_frame.cycle + end_frame.beats + RESET_END_OFFSET
    at = estimate + offset
    if held:
        feed.egress = ("window", estimate - 16 - RESET_HOLD_LEAD, at + 50)
    after = Venue(feed, venue.next + 100, (6, 64))
    restart_after_reset(feed, after, at, length)


# Enable and disable
def enable_split(feed, disable, enable):
    feed.split = "enable"
    feed.status_check = False

    # Enable where no line frame starts near the write, so every frame is
    # either surely disabled or surely received
    while any(enable - 2 <= frame.cycle <= enable + 12 for frame in feed.frames if frame.source != fm.INPUT_RECOVERY):
        enable += 1
    feed.disabled_spans = [(disable + 10, enable + 1, disable + 1, enable + 12)]
    for frame in feed.frames:
        frame.phase = 1 if frame.cycle > enable + 12 else 0
    feed.phase = 1
    write(feed, fm.CONTROL, fm.CONTROL_RECOVERY, cycle=disable)
    # ENDED stays until the next enable
    read(feed, fm.STATUS, 0, mask=0x1B, tag="disabled")
    read(feed, fm.EXPECTED_LO, 0, tag="disabled_clears")
    read(feed, fm.HIGHEST_LO, 0, tag="disabled_clears")
    write(feed, fm.CONTROL, fm.CONTROL_ENABLE | fm.CONTROL_RECOVERY, cycle=enable)
    read(feed, fm.STATUS, 0x1, mask=0x5, tag="enabled_clears_ended")


@case
def disable_mid_traffic(feed):
    venue = Venue(feed, 1, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 1500, [line_a, line_b], skew=(0, 7))
    finish(feed, venue, [line_a, line_b])
    enable_split(feed, 1000, 1400)


@case
def disable_egress_full(feed):
    venue = Venue(feed, 1, (6, 24))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 1500, [line_a, line_b], skew=(0, 7))
    finish(feed, venue, [line_a, line_b])
    feed.egress = ("window", 200, 1100)
    enable_split(feed, 1000, 1400)
    feed.flags["FIFO_LEAVES"] = "1000 1400"


@case
def start_seq_exact(feed):
    venue = Venue(feed, 5000, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 300, [line_a, line_b], skew=(12, 0))
    finish(feed, venue, [line_a, line_b])
    feed.start_seq = 5000
    feed.clean = True


@case
def start_seq_ahead(feed):
    venue = Venue(feed, 5000, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 300, [line_a, line_b], skew=(0, 12), per_packet=10)
    finish(feed, venue, [line_a, line_b])
    feed.start_seq = 5100
    feed.clean = True


@case
def end_then_restart(feed):
    venue = Venue(feed, 1, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    stream(feed, venue, 200, [line_a, line_b], skew=(0, 7))
    finish(feed, venue, [line_a, line_b])
    after = Venue(feed, venue.next + 1, (6, 64))
    stream(feed, after, 30, [line_a, line_b], per_packet=10)
    quiet = max(line_a.cycle, line_b.cycle) + 200
    restart = Venue(feed, 1, (6, 64))
    second_phase(feed, restart, quiet + 400, total=150)
    enable_split(feed, quiet, quiet + 200)
    feed.end_beats = 2


# Recovery timing, line status and egress backpressure around a stall
def lose_on_both(feed, lines, payloads, holes):
    """Send the payloads on every line but those at the indices in holes; the end cycle of line A's frames."""
    ends = {}
    for index, (seq, payload) in enumerate(payloads):
        for line in lines:
            if index in holes:
                line.wait((len(payload) + 50) // 8)
                continue
            frame = line.send(payload)
            if line.source == fm.INPUT_A:
                ends[index] = frame.cycle + frame.beats
    return ends


def hole_range(payloads, index, venue):
    """First number of the packet at index and the number after its last."""
    stop = payloads[index + 1][0] if index + 1 < len(payloads) else venue.next
    return payloads[index][0], stop


def start_without_recovery(feed):
    """Enable the feed with RECOVERY_ENABLE low; the model still judges the run with recovery on."""
    writes = feed.register_writes
    feed.register_writes = lambda: [(address, data & ~fm.CONTROL_RECOVERY if address == fm.CONTROL else data)
                                    for address, data in writes()]


@case
def recovery_toggle_in_stall(feed):
    # Both lines lose one packet and CONTROL.RECOVERY_ENABLE is written inside
    # the stall. On odd seeds the feed starts with recovery off and AB_WAIT at
    # 10,000 ns, and recovery is turned on 200 to 4,000 cycles into the stall,
    # before AB_WAIT runs out, so the hole is requested and answered. On even
    # seeds recovery is on, REQUEST_TIMEOUT is 12,000 ns and the server answers
    # 8,000 cycles after each request. Recovery is turned off 0 to 2,000
    # cycles after the first request frame is offered. No further request may
    # go out, and the hole must be declared lost no later than the timeout of
    # the outstanding request and the decision and drain cycles after it.
    venue = Venue(feed, feed.rng.randint(1, 1 << 40), (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B, FIRST_CYCLE + feed.rng.randint(0, 20))
    payloads = venue.packets(200, per_packet=10)
    hole = feed.rng.randint(2, 8)
    ends = lose_on_both(feed, [line_a, line_b], payloads, {hole})
    finish(feed, venue, [line_a, line_b])
    first, stop = hole_range(payloads, hole, venue)
    feed.retry_limit = feed.rng.randint(1, 3)
    if feed.seed % 2:
        feed.ab_wait = 10000
        stall = ends[hole + 1] + TAKEN_AFTER_FRAME
        feed.timed_writes = [(stall + feed.rng.randint(200, 4000), fm.CONTROL,
                              fm.CONTROL_ENABLE | fm.CONTROL_RECOVERY, fm.OKAY)]
        start_without_recovery(feed)
        feed.server = {"mode": "prompt", "delay": 20, "per_packet": 10, "fraction": 100}
        feed.extra_rules = [("REQUESTS", "eq", 1), ("LOST", "eq", 0), ("RECOVERED", "eq", stop - first)]
        return
    feed.request_timeout = 12000
    feed.server = {"mode": "late", "delay": 8000, "per_packet": 10, "fraction": 100}
    feed.op("WAIT_REQUEST")
    feed.op("WAIT", feed.rng.choice((0, 1, 2, 3, 5, 8, feed.rng.randint(9, 2000))))
    write(feed, fm.CONTROL, fm.CONTROL_ENABLE)
    feed.forced_lost = [(first, stop)]
    latest = feed.request_timeout // feed.time_step + fm.DECISION_CYCLES + fm.LATE_START_CYCLES + fm.DRAIN_CYCLES \
        + len(fm.INPUTS) + fm.GAP_BEAT_CYCLES
    feed.flags["LOSS_AFTER_WRITE"] = f"{fm.CONTROL:x} 0 {latest}"
    feed.extra_rules = [("REQUESTS", "eq", 1), ("REPEATS", "eq", 0), ("LOST", "eq", stop - first)]


@case
def fill_at_timeout(feed):
    # Line A loses one packet and line B carries only that packet, after the
    # first request has gone out. B's frame ends about REQUEST_TIMEOUT after
    # the request decision, the seed moving it one cycle a step from 12
    # cycles before to 19 after, across the repeat decision. The server
    # answers long after, so line B fills the hole whether or not the request
    # was repeated first. The content is the same for every seed.
    feed.rng = random.Random("fill_at_timeout")
    venue = Venue(feed, 300, (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B)
    feed.ab_wait = 200
    feed.request_timeout = 1000
    hole, reveal_end = send_with_hole(venue, line_a)
    copy = fm.build_frame(hole, feed.networks[fm.INPUT_B])
    decision = reveal_end + feed.ab_wait // feed.time_step + FILL_OFFSET
    line_b.cycle = decision + feed.request_timeout // feed.time_step + feed.seed % 32 - 12 - (len(copy) + 7) // 8
    line_b.send(hole)
    finish(feed, venue, [line_a, line_b])
    feed.server = {"mode": "late", "delay": 6000, "per_packet": 20, "fraction": 100}
    feed.extra_rules = [("LOST", "eq", 0), ("GAPS_FILLED", "ge", 1), ("REQUESTS", "ge", 1), ("REPEATS", "le", 1)]


@case
def line_down_in_recovery(feed):
    # Both lines lose one packet, send three more and then stay silent for
    # longer than LINE_TIMEOUT, so both go down while the hole is recovered.
    # On odd seeds the server answers once the lines are down, and on even
    # seeds it never answers and the hole is declared lost after the
    # retries. The script waits for both LINE_DOWN bits, then checks irq,
    # STATUS and the W1C of the bits before the lines finish the session.
    venue = Venue(feed, feed.rng.randint(1, 1 << 40), (6, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B, FIRST_CYCLE + feed.rng.randint(0, 20))
    feed.line_timeout = 2 * feed.rng.randint(1000, 2500)
    timeout = feed.line_timeout // feed.time_step
    hole = feed.rng.randint(2, 5)
    payloads = venue.packets(10 * (hole + 4), per_packet=10)
    ends = lose_on_both(feed, [line_a, line_b], payloads, {hole})
    first, stop = hole_range(payloads, hole, venue)
    quiet_from = max(line_a.cycle, line_b.cycle)
    for line in (line_a, line_b):
        line.cycle = quiet_from + timeout + feed.rng.randint(2500, 5000)
    stream(feed, venue, 100, [line_a, line_b], per_packet=10)
    finish(feed, venue, [line_a, line_b])
    if feed.seed % 2:
        delay = quiet_from - ends[hole + 1] + timeout + feed.rng.randint(300, 1500)
        feed.request_timeout = 2 * (delay + 2000)
        feed.server = {"mode": "prompt", "delay": delay, "per_packet": 10, "fraction": 100}
        feed.extra_rules = [("LOST", "eq", 0), ("RECOVERED", "eq", stop - first)]
        status = 0x1B
    else:
        feed.request_timeout = 2 * feed.rng.randint(300, 1500)
        feed.retry_limit = feed.rng.randint(1, 3)
        feed.server = {"mode": "never", "delay": 0, "per_packet": 0, "fraction": 0}
        status = 0x3
    write(feed, fm.INTERRUPT_MASK, 0x3, cycle=5)
    feed.op("POLL", fm.INTERRUPT_STATUS, 0x3, 0x3, quiet_from + timeout + 2000)
    read(feed, fm.STATUS, status, mask=0x303 if status == 0x3 else 0x31F, tag="lines_down_in_stall")
    feed.op("IRQ", 1)
    write(feed, fm.INTERRUPT_STATUS, 0x3)
    read(feed, fm.INTERRUPT_STATUS, 0, mask=0x3, tag="w1c_lines_down")
    feed.op("IRQ", 0)


@case
def egress_held_at_loss(feed):
    # Both lines lose one packet, in the middle of the session or just
    # before its end, and the egress holds TREADY low for 1 to 700 cycles
    # from about the loss decision, or the answer's arrival. The seed picks
    # recovery off, a server that never answers, or one that answers at once.
    # The session carries 250 messages, so the window cannot fill and no
    # frame may be dropped.
    venue = Venue(feed, feed.rng.randint(1, 1 << 40), (20, 64))
    line_a = Line(feed, fm.INPUT_A)
    line_b = Line(feed, fm.INPUT_B, FIRST_CYCLE + feed.rng.randint(0, 20))
    payloads = venue.packets(250, per_packet=10)
    tail = feed.rng.random() < 0.3
    hole = len(payloads) - 1 if tail else feed.rng.randint(3, 15)
    ends = lose_on_both(feed, [line_a, line_b], payloads, {hole})
    first, stop = hole_range(payloads, hole, venue)
    finish(feed, venue, [line_a, line_b], gap=feed.rng.choice((0, 40)))
    if tail:
        end_frame = next(frame for frame in feed.frames[::-1] if frame.source == fm.INPUT_A)
        stall = end_frame.cycle + end_frame.beats + TAKEN_AFTER_FRAME
    else:
        stall = ends[hole + 1] + TAKEN_AFTER_FRAME
    mode = feed.seed % 3
    if mode == 0:
        feed.recovery_enable = False
        event = stall + feed.ab_wait // feed.time_step
    elif mode == 1:
        feed.retry_limit = 1
        feed.request_timeout = 600
        feed.server = {"mode": "never", "delay": 0, "per_packet": 0, "fraction": 0}
        event = stall + (feed.ab_wait + 2 * feed.request_timeout) // feed.time_step
    else:
        feed.server = {"mode": "prompt", "delay": 20, "per_packet": 10, "fraction": 100}
        event = stall + feed.ab_wait // feed.time_step + 60
    hold = event + feed.rng.randint(-60, 30)
    feed.egress = ("window", hold, hold + feed.rng.randint(1, 700))
    feed.extra_rules = [("LOST", "eq", 0 if mode == 2 else stop - first)]


def generate(name, seed):
    if name not in CASES:
        raise SystemExit(f"unknown feed case {name}")
    feed = new_case(name, seed)
    CASES[name](feed)
    last = max([frame.cycle + frame.beats for frame in feed.frames] or [0])
    feed.watchdog = max(feed.watchdog, 20 * last + 100000)
    if feed.end_number is None and feed.messages:
        feed.done_at = max(feed.messages) + 1
    return feed


def main():
    parser = argparse.ArgumentParser(description="Write a feed handler case and its expected outcome")
    parser.add_argument("--case", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--build", default="feed")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    feed = generate(args.case, args.seed)
    expect = fm.expect_case(feed)
    fm.write_stimulus(os.path.join(args.out, "stim.txt"), feed, GENERATOR)
    fm.write_expect(os.path.join(args.out, "expect.txt"), feed, expect, GENERATOR)
    delivered = sum(outcome == "D" for outcome in expect.outcome.values())
    print(f"case {args.case} seed {args.seed}: {len(feed.frames)} frames, {len(feed.messages)} messages, "
          f"{delivered} must be delivered, {sum(o == 'L' for o in expect.outcome.values())} must be lost")
    return 0


if __name__ == "__main__":
    sys.exit(main())
