#!/usr/bin/env python3
# Top-level case generator

import argparse
import heapq
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gz_model as gz  # noqa: E402

T0 = 1_000_000
STEP = 2
BOTH = ("nbbo", "montage")
NBBO = ("nbbo",)
CASES = {}


def case(builds, mode):
    def register(function):
        CASES[function.__name__] = (builds, mode, function)
        return function
    return register


class Case:
    def __init__(self, name, build, seed, num_symbols):
        self.name = name
        self.build = build
        self.num_symbols = num_symbols
        self.rng = random.Random("%s:%d" % (name, seed))
        self.timeline = gz.TimeLine(T0, STEP)
        self.events = []
        self.sequence = [1 + 1000 * v for v in range(gz.NUM_VENUES)]
        self.beat_cycles = set()
        self.checks = []
        self.regs = []
        self.end_cycle = None
        self.baseline = None
        self.segments = []

    # Venue beats

    def beat(self, cycle, venue, value):
        if (venue, cycle) in self.beat_cycles:
            raise ValueError("%s: venue %d has two beats at cycle %d" % (self.name, venue, cycle))
        self.beat_cycles.add((venue, cycle))
        self.events.append(gz.Event("BEAT", cycle, (venue, value)))

    def next_sequence(self, venue, sequence):
        if sequence is None:
            sequence = self.sequence[venue]
        self.sequence[venue] = sequence + 1
        return sequence

    def update(self, cycle, venue, symbol, bid_price, bid_size, ask_price, ask_size, sequence=None):
        sequence = self.next_sequence(venue, sequence)
        self.beat(cycle, venue, gz.encode_record(symbol, sequence, bid_price, ask_price,
                                                 bid_size, ask_size))

    def clear(self, cycle, venue, symbol, sequence=None, bid_price=0, ask_price=0):
        sequence = self.next_sequence(venue, sequence)
        self.beat(cycle, venue, gz.encode_record(symbol, sequence, bid_price, ask_price,
                                                 clear=True))

    def heartbeat(self, cycle, venue, **fields):
        self.beat(cycle, venue, gz.encode_record(heartbeat=True, **{
            "symbol": 0, "sequence": 0, **fields}))

    def random_quote(self, cycle, venue, symbol, spread=20):
        bid = 10_000 + self.rng.randrange(-spread, spread)
        ask = bid + self.rng.randrange(1, 8)
        bid_size = self.rng.randrange(1, 500) if self.rng.random() > 0.05 else 0
        ask_size = self.rng.randrange(1, 500) if self.rng.random() > 0.05 else 0
        self.update(cycle, venue, symbol, bid, bid_size, ask, ask_size)

    # Control port

    def write(self, cycle, address, data, strb=None, slverr=False):
        self.events.append(gz.Event("WRITE", cycle, (address, data, 0xF if strb is None else strb, slverr)))

    def read(self, cycle, address, expected=0, mask=0, slverr=False):
        self.events.append(gz.Event("READ", cycle, (address, expected, mask, slverr)))

    def configure(self, cycle, commit=True, **values):
        """Write shadow registers on consecutive cycles, then COMMIT."""
        offsets = {"mask": gz.CFG_MASK, "tie_rule": gz.CFG_TIE, "stale_timeout": gz.CFG_STALE,
                   "rank": gz.CFG_RANK, "share": gz.CFG_SHARE, "credit_max": gz.CFG_CREDIT,
                   "pool_limit": gz.CFG_POOL}
        for name, value in values.items():
            if isinstance(value, dict):
                for venue, item in value.items():
                    self.write(cycle, gz.SHADOW_BASE + offsets[name] + 4 * venue, item)
                    cycle += 1
            else:
                self.write(cycle, gz.SHADOW_BASE + offsets[name], value)
                cycle += 1
        if commit:
            self.write(cycle, gz.REG_COMMIT, 1)
            cycle += 1
        return cycle

    def ready(self, cycle, value):
        self.events.append(gz.Event("READY", cycle, (value,)))

    def ready_random(self, cycle, percent, seed):
        self.events.append(gz.Event("READYRAND", cycle, (percent, seed)))

    def ready_pattern(self, start, stop, high, low):
        """Raise TREADY for high cycles, then drop it for low cycles, from start to stop."""
        for cycle in range(start, stop, high + low):
            self.ready(cycle, 1)
            self.ready(cycle + high, 0)

    def read_counters(self, cycle):
        """Read every counter with nothing compared, for check.py."""
        for venue in range(gz.NUM_VENUES):
            base = gz.COUNTER_BASE + gz.COUNTER_STRIDE * venue
            for offset in (gz.CNT_ACCEPTED, gz.CNT_REJECTED, gz.CNT_DROPPED):
                self.read(cycle, base + offset)
                self.read(cycle, base + offset + 4)
            self.read(cycle, base + gz.CNT_MAX_DEPTH)
        self.read(cycle, gz.REG_GAP)
        self.read(cycle, gz.REG_STATUS)
        return cycle

    def jump(self, cycle, delta):
        self.timeline.jumps.append((cycle, delta))
        self.events.append(gz.Event("JUMP", cycle, (delta,)))

    def read_status_every(self, start, stop, period):
        for cycle in range(start, stop, period):
            self.read(cycle, gz.REG_STATUS)
            self.read(cycle, gz.REG_EPOCH)

    def last_cycle(self):
        return max(event.cycle for event in self.events)

    def reset(self, cycle, length):
        """Hold reset from cycle; later events count from the next cycle 0."""
        if any(e.kind == "BEAT" and e.cycle >= cycle for e in self.events):
            raise ValueError("%s: venue beat at or after the reset cycle %d" % (self.name, cycle))
        self.segments.append((self.events, gz.Event("RESET", cycle, (length,))))
        self.events = []
        self.beat_cycles = set()

    def end(self, cycle):
        self.end_cycle = cycle


# Conformance of exact cases

def check_conforming(case, share=None, credit_max=None):
    """Raise if a venue's arrivals exceed its credit cap plus its share."""
    share = share or [14] * gz.NUM_VENUES
    credit_max = credit_max or [8] * gz.NUM_VENUES
    for venue in range(gz.NUM_VENUES):
        cycles = sorted(e.cycle for e in case.events
                        if e.kind == "BEAT" and e.args[0] == venue)
        balance = credit_max[venue] - 1
        last = 0
        for cycle in cycles:
            balance = min(credit_max[venue], balance + (cycle - last) * share[venue] / 256)
            last = cycle
            if balance < 1:
                raise ValueError("%s: venue %d is not conforming at cycle %d" % (case.name, venue, cycle))
            balance -= 1


def bucket_arrivals(rng, start, stop, rate, share=14, credit_max=8):
    """Random arrival cycles at a rate, thinned to stay within the share."""
    balance = credit_max - 1
    last = start
    cycles = []
    for cycle in range(start, stop):
        if rng.random() >= rate:
            continue
        candidate = min(credit_max, balance + (cycle - last) * share / 256)
        if candidate < 1.5:
            continue
        balance = candidate - 1
        last = cycle
        cycles.append(cycle)
    return cycles


# Shared traffic

def quote_or_clear(case, cycle, venue, symbols, spread):
    """A random quote on one of the first symbols, or one time in ten a clear."""
    symbol = case.rng.randrange(symbols)
    if case.rng.random() < 0.1:
        case.clear(cycle, venue, symbol)
    else:
        case.random_quote(cycle, venue, symbol, spread=spread)


def conforming_quotes(case, start, stop, symbols, spread):
    """Quotes and clears from every venue within its default share."""
    for venue in range(gz.NUM_VENUES):
        for cycle in bucket_arrivals(case.rng, start + venue, stop, 0.045):
            quote_or_clear(case, cycle, venue, symbols, spread)


def venue_streams(case, rng, venues, start, stop, rate, share=14, sizes=1000):
    """Records within each venue's share on its own 256 symbols, each raising the prices."""
    for venue in venues:
        for k, cycle in enumerate(bucket_arrivals(rng, start, stop, rate, share=share)):
            case.update(cycle, venue, 256 * venue + k % 256, 10_000 + k, 1 + k % sizes, 20_000 + k, 1 + k % sizes)


def send_heartbeats(case, start, stop, period, silent=None, silent_from=0):
    """Heartbeats from every venue, one cycle apart per venue; the silent venue stops at silent_from."""
    for venue in range(gz.NUM_VENUES):
        for cycle in range(start + venue, stop, period):
            if venue != silent or cycle < silent_from:
                case.heartbeat(cycle, venue)


# Core cases

@case(BOTH, "exact")
def single_update(case):
    case.update(20, 3, 5, 10_000, 100, 10_004, 200)


@case(BOTH, "exact")
def replace_own_quote(case):
    case.update(20, 2, 7, 10_000, 100, 10_010, 50)
    case.update(60, 2, 7, 10_002, 100, 10_010, 50)
    case.update(100, 2, 7, 10_002, 300, 10_010, 50)
    case.update(140, 2, 7, 10_002, 300, 10_010, 50)
    case.update(180, 2, 7, 9_990, 300, 10_020, 70)
    case.update(220, 2, 7, 9_990, 0, 10_020, 70)


@case(BOTH, "exact")
def all_venues_one_symbol(case):
    for venue in range(gz.NUM_VENUES):
        bid = 10_000 + case.rng.randrange(-8, 8)
        case.update(20 + venue, venue, 100, bid, case.rng.randrange(1, 100),
                    bid + case.rng.randrange(1, 12), case.rng.randrange(1, 100))
    for step, venue in enumerate(reversed(range(gz.NUM_VENUES))):
        bid = 10_000 + case.rng.randrange(-4, 4)
        case.update(200 + step, venue, 100, bid, 50, bid + 4, 50)
    for venue in range(gz.NUM_VENUES):
        case.clear(400 + venue, venue, 100)


@case(BOTH, "exact")
def winner_clears(case):
    case.update(20, 1, 9, 10_000, 100, 10_010, 100)
    case.update(21, 2, 9, 10_002, 100, 10_008, 100)
    case.update(22, 3, 9, 10_001, 100, 10_009, 100)
    case.clear(100, 2, 9)
    case.update(140, 3, 9, 10_001, 100, 10_012, 100)
    case.clear(180, 3, 9)
    case.clear(220, 1, 9)
    case.clear(260, 4, 9)
    case.update(300, 5, 9, 10_000, 10, 10_001, 10)
    case.clear(340, 5, 9)


def tie_cases(case, tie_rule):
    rank = {v: (gz.NUM_VENUES - 1 - v) for v in range(gz.NUM_VENUES)}
    rank[5] = rank[6] = 0
    case.configure(0, tie_rule=tie_rule, rank=rank)
    # Full ties on one cycle go by rank
    for venue in (4, 9, 12):
        case.update(200, venue, 10, 10_000, 100, 10_005, 100)
    # Equal ranks fall back to the lower venue
    for venue in (6, 5):
        case.update(240, venue, 11, 10_000, 100, 10_005, 100)
    # Size before time before rank
    case.update(300, 1, 12, 10_000, 100, 10_005, 300)
    case.update(320, 2, 12, 10_000, 200, 10_005, 200)
    case.update(340, 3, 12, 10_000, 200, 10_005, 300)
    # Time then rank
    case.update(400, 7, 13, 10_000, 50, 10_006, 50)
    case.update(420, 8, 13, 10_000, 50, 10_006, 50)
    case.update(440, 8, 13, 10_000, 60, 10_006, 60)
    case.update(460, 7, 13, 10_000, 60, 10_006, 60)
    case.clear(480, 7, 13)


@case(BOTH, "exact")
def tie_rank_size_time(case):
    tie_cases(case, gz.TIE_SIZE_TIME_RANK)


@case(BOTH, "exact")
def tie_rank_time(case):
    tie_cases(case, gz.TIE_TIME_RANK)


@case(BOTH, "exact")
def locked_crossed(case):
    case.update(20, 1, 30, 10_000, 10, 10_010, 10)
    case.update(60, 2, 30, 9_990, 10, 10_000, 10)
    case.update(100, 2, 30, 9_980, 10, 9_999, 10)
    case.update(140, 3, 30, 10_005, 10, 10_006, 10)
    case.update(180, 1, 30, 10_000, 0, 10_010, 10)
    case.clear(220, 2, 30)
    case.update(260, 4, 31, 10_000, 10, 10_001, 10)
    case.update(300, 5, 31, 10_001, 10, 10_003, 10)
    case.clear(340, 4, 31)


@case(BOTH, "rules")
def flood_backpressure(case):
    case.ready_random(0, 30, 7)
    for cycle in range(20, 3020):
        for venue in range(gz.NUM_VENUES):
            if case.rng.random() < 0.5:
                case.random_quote(cycle, venue, case.rng.randrange(64))
    case.ready(3100, 1)
    case.read_counters(3400)


@case(BOTH, "exact")
def random_within_shares(case):
    conforming_quotes(case, 20, 4000, 32, 6)


@case(BOTH, "rules")
def random_above_shares(case):
    rates = [case.rng.choice((0.02, 0.05, 0.1, 0.2)) for _ in range(gz.NUM_VENUES)]
    case.ready_random(0, 70, 11)
    for cycle in range(20, 5020):
        for venue in range(gz.NUM_VENUES):
            if case.rng.random() < rates[venue]:
                quote_or_clear(case, cycle, venue, 48, 6)
    case.ready(5100, 1)
    case.read_counters(5300)


# Throughput

def throughput(case, updates, one_symbol):
    start = 20
    marker = case.num_symbols - 1
    for k in range(updates - 1):
        symbol = 0 if one_symbol else case.rng.randrange(marker)
        case.random_quote(start + k, k % gz.NUM_VENUES, symbol, spread=10)
    last = start + updates - 1
    case.update(last, (updates - 1) % gz.NUM_VENUES, marker, 10_000, 1, 10_001, 1)
    case.read_counters(last + 300)
    case.checks.append("THROUGHPUT %d" % updates)
    case.checks.append("NODROP")


@case(BOTH, "rules")
def throughput_random_200k(case):
    throughput(case, 200_000, False)


@case(BOTH, "rules")
def throughput_one_symbol_200k(case):
    throughput(case, 200_000, True)


@case(BOTH, "rules")
def throughput_random_20k(case):
    throughput(case, 20_000, False)


@case(BOTH, "rules")
def throughput_one_symbol_20k(case):
    throughput(case, 20_000, True)


# Latency

@case(BOTH, "exact")
def latency_isolated(case):
    for k in range(200):
        case.update(20 + 100 * k, case.rng.randrange(gz.NUM_VENUES), k * 37 % case.num_symbols,
                    10_000 + k, 10 + k, 10_100 + k, 20 + k)
    case.checks.append("LATENCY %d" % gz.LATENCY_TARGET[case.build])


# Ingress

@case(NBBO, "exact")
def sequence_gap_ahead(case):
    case.update(20, 1, 40, 10_000, 10, 10_010, 10, sequence=10)
    case.update(40, 1, 40, 10_001, 10, 10_010, 10, sequence=11)
    case.update(60, 1, 40, 10_002, 10, 10_010, 10, sequence=13)
    case.update(80, 1, 40, 10_003, 10, 10_010, 10, sequence=14)
    case.read(150, gz.REG_GAP, 0x2, 0xFFFFFFFF)
    case.write(160, gz.REG_GAP, 0x2)
    case.read(200, gz.REG_GAP, 0x0, 0xFFFFFFFF)
    # An ahead record that repeats the last quote still publishes
    case.update(260, 1, 40, 10_003, 10, 10_010, 10, sequence=20)
    # An ahead record rejected for its symbol marks the next stored entry
    case.update(300, 1, case.num_symbols, 10_003, 10, 10_010, 10, sequence=30)
    case.update(340, 1, 40, 10_003, 10, 10_010, 10, sequence=31)
    case.update(380, 2, 41, 10_003, 10, 10_010, 10, sequence=5)
    case.update(420, 2, 41, 10_004, 10, 10_010, 10, sequence=7)


@case(NBBO, "exact")
def sequence_duplicate_behind(case):
    case.update(20, 2, 50, 10_000, 10, 10_010, 10, sequence=5)
    case.update(40, 2, 50, 10_001, 10, 10_010, 10, sequence=6)
    case.update(60, 2, 50, 10_009, 10, 10_010, 10, sequence=6)
    case.update(80, 2, 50, 10_009, 10, 10_010, 10, sequence=4)
    case.update(100, 2, 50, 10_002, 10, 10_010, 10, sequence=7)
    case.update(140, 3, 51, 10_002, 10, 10_010, 10, sequence=(1 << 64) - 2)
    case.update(160, 3, 51, 10_003, 10, 10_010, 10, sequence=0)
    case.update(180, 3, 51, 10_004, 10, 10_010, 10, sequence=(1 << 64) - 1)


@case(NBBO, "exact")
def own_quote_cross(case):
    case.update(20, 4, 60, 10_000, 10, 10_000, 10)
    case.update(40, 4, 60, 10_001, 10, 10_000, 10)
    case.update(60, 4, 60, 10_001, 10, 10_000, 0)
    case.update(80, 4, 60, 10_001, 0, 10_000, 10)
    case.update(100, 4, 60, 10_000, 10, 10_001, 10)
    case.clear(140, 4, 60, bid_price=10_005, ask_price=10_001)


@case(NBBO, "exact")
def symbol_out_of_range(case):
    for cycle, symbol in ((20, case.num_symbols), (40, 0xFFFF_FFFF), (60, 1 << 16),
                          (80, case.num_symbols - 1), (100, 0)):
        case.update(cycle, 5, symbol, 10_000, 10, 10_010, 10)


@case(NBBO, "exact")
def heartbeats(case):
    case.heartbeat(20, 6, sequence=500, symbol=77, bid_price=10_000, bid_size=10,
                   ask_price=10_001, ask_size=10)
    case.update(40, 6, 70, 10_000, 10, 10_010, 10, sequence=1)
    case.heartbeat(60, 6, sequence=999, symbol=0xFFFF_FFFF, bid_price=10_001, ask_price=10_000,
                   bid_size=5, ask_size=5)
    case.update(80, 6, 70, 10_001, 10, 10_010, 10, sequence=2)
    case.beat(100, 6, gz.encode_record(70, 0, clear=True, heartbeat=True))
    case.update(120, 6, 71, 10_001, 10, 10_010, 10, sequence=3)
    case.beat(140, 7, gz.encode_record(70, 1, 10_004, 10_005, 10, 10, heartbeat=True,
                                       reserved=gz.RESERVED_RECORD_BITS))


@case(NBBO, "exact")
def clears(case):
    case.clear(20, 8, 80)
    case.update(40, 8, 80, 10_000, 10, 10_010, 10)
    case.update(41, 9, 80, 9_999, 10, 10_009, 10)
    case.clear(80, 8, 80)
    case.clear(120, 8, 80)
    case.update(160, 8, 80, 10_000, 10, 10_010, 10)
    case.clear(200, 9, 80, bid_price=5, ask_price=4)
    case.clear(240, 8, 80)


def held_pool(case, pool_limit, senders, records, spacing):
    """Fill the egress path from venue 0, then send from held venues."""
    limits = [32] * gz.NUM_VENUES
    for venue, limit in pool_limit.items():
        limits[venue] = limit
    if pool_limit:
        case.configure(0, pool_limit=pool_limit)
    fill_egress_path(case, 100)
    arrivals = []
    for k in range(records):
        for slot, venue in enumerate(senders):
            cycle = 600 + spacing * k + slot
            case.update(cycle, venue, 1000 + 64 * venue + k % 64, 10_000, 1 + k, 10_010, 1)
            arrivals.append((cycle, venue))
    held_until = 600 + spacing * records + 200
    stored, dropped = gz.held_storage(arrivals, limits)
    case.read_counters(held_until - 100)
    case.ready(held_until, 1)
    for slot, venue in enumerate(senders):
        case.update(held_until + 1000 + slot, venue, 2000 + venue, 10_100, 1, 10_110, 1)
    case.read_counters(held_until + 1200)
    return stored, dropped


def expect_held(case, venues, stored, dropped, extra_accept=1):
    for venue in venues:
        base = gz.COUNTER_BASE + gz.COUNTER_STRIDE * venue
        case.checks.append("DROPS %d %d" % (venue, dropped[venue]))
        case.regs.append((base + gz.CNT_DROPPED, dropped[venue]))
        case.regs.append((base + gz.CNT_ACCEPTED, stored[venue] + extra_accept))
        case.regs.append((base + gz.CNT_MAX_DEPTH, stored[venue]))


@case(NBBO, "rules")
def drop_gap_marker(case):
    stored, dropped = held_pool(case, {}, [5], 60, 20)
    expect_held(case, [5], stored, dropped)


@case(NBBO, "rules")
def pool_limit_reached(case):
    stored, dropped = held_pool(case, {5: 4, 6: 0}, [5, 6, 7], 40, 20)
    expect_held(case, [5, 6, 7], stored, dropped)


@case(NBBO, "rules")
def pool_full(case):
    limits = {v: 100 for v in range(1, gz.NUM_VENUES)}
    limits[0] = 0
    senders = list(range(1, gz.NUM_VENUES))
    stored, dropped = held_pool(case, limits, senders, 60, 20)
    offered = 60 * len(senders)
    fixed = gz.RESERVED_DEPTH * len(senders) + gz.POOL_DEPTH
    case.checks.append("DROPSUM %x %d %d" % (sum(1 << v for v in senders),
                                             offered - fixed - len(senders), offered - fixed))


@case(BOTH, "exact")
def equal_stamps(case):
    for venue, bid in ((11, 10_001), (3, 10_002), (7, 10_001)):
        case.update(20, venue, 90, bid, 10, 10_010, 10)
    for venue in range(gz.NUM_VENUES):
        case.update(60, venue, 91 + venue, 10_000 + venue, 10, 10_020, 10)
    for venue in (2, 9, 14):
        case.update(100, venue, 90, 10_002, 10, 10_009, 10)


@case(NBBO, "rules")
def share_zero_flood(case):
    share = {5: 0}
    case.configure(0, share=share)
    conforming = [1, 2, 3, 4, 6, 7]
    for venue in conforming:
        for cycle in bucket_arrivals(case.rng, 200, 4200, 0.04):
            case.random_quote(cycle, venue, 200 + case.rng.randrange(32), spread=6)
    for cycle in range(200, 4200):
        case.random_quote(cycle, 5, case.rng.randrange(64), spread=6)
    case.read_counters(4500)
    case.checks.append("CONFORMING %04x" % sum(1 << v for v in conforming))


@case(NBBO, "exact")
def resync_restart(case):
    for k in range(4):
        case.update(20 + 20 * k, 3, 20, 10_000 + k, 10, 10_010, 10, sequence=100 + k)
    case.update(200, 3, 20, 10_005, 10, 10_010, 10, sequence=1)
    case.update(220, 3, 20, 10_006, 10, 10_010, 10, sequence=2)
    case.write(300, gz.REG_RESYNC, 0x8)
    case.read(400, gz.REG_RESYNC, 0x8, 0xFFFFFFFF)
    case.update(500, 3, 20, 10_007, 10, 10_010, 10, sequence=1)
    case.update(520, 3, 20, 10_008, 10, 10_010, 10, sequence=2)
    case.read(600, gz.REG_RESYNC, 0x0, 0xFFFFFFFF)


@case(NBBO, "rules")
def stale_lockout(case):
    timeout = 4000
    case.configure(0, stale_timeout=timeout)
    send_heartbeats(case, 100, 9000, 500, silent=4, silent_from=1000)
    for symbol in (1, 2, 3):
        case.update(200 + symbol, 4, symbol, 10_005, 10, 10_006, 10)
        case.update(300 + symbol, 6, symbol, 10_000, 10, 10_010, 10)
    for cycle in range(1200, 3000, 300):
        case.update(cycle, 4, 1, 10_004, 10, 10_007, 10, sequence=1)
    case.write(5000, gz.REG_RESYNC, 1 << 4)
    case.update(5200, 4, 2, 10_003, 10, 10_008, 10, sequence=1)
    case.read_status_every(1000, 6000, 250)
    case.configure(9100, stale_timeout=0)
    case.read_counters(9300)


@case(NBBO, "rules")
def commit_pending_clears(case):
    # Commit the idle block first; nothing was issued before the copy, so the
    # bit must already be clear when the read that follows the commit is served
    case.write(20, gz.REG_COMMIT, 1)
    case.read(20, gz.REG_STATUS, 0x0, 0x2)

    # Check that COMMIT_PENDING falls once the ops before each commit have left
    for first in (100, 2000, 4000):
        case.configure(first, mask=0xFFFF if first != 2000 else 0x7FFF)
        for k in range(200):
            case.update(first + 20 + k, k % 16, 100 + k % 7, 10_000 + k, 10, 10_100 + k, 10)
        case.read(first + 1200, gz.REG_STATUS, 0x0, 0x2)


@case(BOTH, "rules")
def commit_pending_held(case):
    # Hold egress so published beats of epoch 0 wait in the block across a
    # commit; the sweep that the commit starts must not clear the bit early
    case.ready(0, 0)
    for k in range(10):
        case.update(20 + k, k, 10 + k, 10_000, 10, 10_100, 10)
    case.write(100, gz.REG_COMMIT, 1)
    for cycle in (300, 800, 1500):
        case.read(cycle, gz.REG_STATUS, 0x2, 0x2)
    case.ready(2000, 1)
    case.read(2600, gz.REG_STATUS, 0x0, 0x2)


@case(NBBO, "rules")
def stale_long_age(case):
    # Age every venue to 0xFFFFF000 ns, so the low half of the age borrows from
    # a zero second part; that is the one corner of the split age compare that
    # short ages never reach. Every venue's liveness time is T0 from
    # initialization, because no record arrives.
    case.configure(0, stale_timeout=0x1000_0000)
    case.read(100, gz.REG_STALE, 0x0000, 0xFFFF)
    jump_cycle = 1000
    case.jump(jump_cycle, 0xFFFF_F000 - STEP * jump_cycle)
    for cycle in range(jump_cycle + 20, jump_cycle + 1500, 300):
        case.read(cycle, gz.REG_STALE, 0xFFFF, 0xFFFF)
    case.configure(3000, stale_timeout=0)


# Isolation

ISOLATION_START = 66_000

def isolation(case, loaded, start=300):
    share = {v: 8 for v in range(1, gz.NUM_VENUES)}
    share[0] = 104
    case.configure(0, share=share)
    # Seed the conforming load apart from --seed, because the loaded and baseline runs must offer the same arrivals
    rng = random.Random("isolation")
    stop = start + 20_000
    venue_streams(case, rng, range(1, gz.NUM_VENUES), start, stop, 0.4 / 15, share=8)
    if loaded:
        for k, cycle in enumerate(range(start, stop)):
            case.update(cycle, 0, 4096 + k % 4096, 10_000 + k % 5000, 1 + k % 1000,
                        20_000 + k % 5000, 1 + k % 1000)
    case.read_counters(stop + 300)
    case.checks.append("CONFORMING fffe")


@case(BOTH, "rules")
def isolation_loaded(case):
    # Offer the load once the sweep of the configuring commit has ended, because
    # the requirement's load has no sweep; isolation_during_sweep covers one.
    isolation(case, True, ISOLATION_START)
    case.checks.append("ISOLATION 0 48 0.59 %d %d" % (ISOLATION_START, ISOLATION_START + 20_000))
    case.baseline = "isolation_baseline"


@case(BOTH, "rules")
def isolation_baseline(case):
    isolation(case, False, ISOLATION_START)
    case.checks.append("NODROP")


# Venue state and sweeps

def populate(case, venue, symbols, start):
    for k, symbol in enumerate(symbols):
        case.update(start + k, venue, symbol, 10_000 + symbol % 100, 5, 10_200 + symbol % 100, 5)
    return start + len(symbols)


@case(BOTH, "rules")
def sweep_target(case):
    # Venue 15 holds the best bid and ask of every symbol, so dropping it from the mask changes every result
    for symbol in range(case.num_symbols):
        case.update(20 + symbol, 15, symbol, 20_000, 5, 20_001, 5)
    cycle = 20 + case.num_symbols + 500
    commit_cycle = cycle + 2000
    for k in range(cycle, commit_cycle + 70_000):
        # Live updates after the commit go only to symbols the sweep has passed with a wide margin
        passed = (k - commit_cycle) // gz.SWEEP_PERIOD - 600
        if k < commit_cycle:
            symbol = case.rng.randrange(case.num_symbols)
        else:
            symbol = case.rng.randrange(passed if passed > 64 else 64)
        bid = 10_000 + case.rng.randrange(20)
        case.update(k, k % 15, symbol, bid, case.rng.randrange(1, 100), 30_000 + case.rng.randrange(20),
                    case.rng.randrange(1, 100))
    case.configure(commit_cycle, mask=0x7FFF)
    case.read_status_every(commit_cycle, commit_cycle + 72_000, 500)
    case.read_counters(commit_cycle + 72_000)
    case.checks.append("SWEEP %d 66000" % (commit_cycle + 1))
    case.checks.append("FINAL")


@case(BOTH, "rules")
def commit_sweep_same_symbol(case):
    cycle = populate(case, 15, range(64), 20) + 200
    populate(case, 14, range(64), cycle)
    commit_cycle = cycle + 400
    for k in range(commit_cycle - 300, commit_cycle + 1500):
        venue = 1 + k % 3
        case.random_quote(k, venue, case.rng.randrange(64), spread=4)
    case.configure(commit_cycle, mask=0x7FFF)
    case.read_status_every(commit_cycle, commit_cycle + 2000, 20)
    case.read_counters(commit_cycle + 70_000)
    case.checks.append("FINAL")


@case(BOTH, "rules")
def second_commit_during_sweep(case):
    cycle = populate(case, 15, range(256), 20) + 200
    first = cycle + 200
    second = first + 3000
    for venue in range(1, 4):
        for k in bucket_arrivals(case.rng, first - 100, second + 3000, 0.05):
            case.random_quote(k, venue, case.rng.randrange(256), spread=4)
    case.configure(first, mask=0x7FFF)
    case.configure(second, mask=0xFFFF, tie_rule=gz.TIE_TIME_RANK)
    case.read_status_every(first, second + 4000, 50)
    case.read_counters(second + 70_000)
    case.checks.append("FINAL")


@case(BOTH, "rules")
def halt_stale_during_sweep(case):
    timeout = 6000
    cycle = populate(case, 15, range(128), 20) + 100
    populate(case, 9, range(128), cycle)
    case.configure(400, stale_timeout=timeout)
    send_heartbeats(case, 500, 12_000, 800, silent=9, silent_from=1000)
    for venue in range(1, 4):
        for k in bucket_arrivals(case.rng, 600, 12_000, 0.04):
            if (venue, k) not in case.beat_cycles:
                case.random_quote(k, venue, case.rng.randrange(128), spread=4)
    case.write(2000, gz.REG_HALT, 1 << 15)
    case.write(7000, gz.REG_HALT, 0)
    case.read_status_every(1500, 12_000, 250)
    case.configure(12_100, stale_timeout=0)
    case.read_counters(12_300)


@case(NBBO, "exact")
def refused_commit(case):
    case.configure(0, share={0: 15})
    case.read(100, gz.REG_STATUS, gz.STATUS_INIT_DONE | gz.STATUS_COMMIT_ERROR, 0xB)
    case.read(101, gz.REG_EPOCH, 0, 0xFFFFFFFF)
    case.read(102, gz.ACTIVE_BASE + gz.CFG_SHARE, 14, 0xFFFFFFFF)
    case.write(200, gz.REG_COMMIT_ERROR, 1)
    case.configure(210, share={0: 14}, credit_max={3: 17})
    case.read(300, gz.REG_COMMIT_ERROR, 1, 0xFFFFFFFF)
    case.write(310, gz.REG_COMMIT_ERROR, 1)
    case.configure(320, credit_max={3: 16}, tie_rule=gz.TIE_TIME_RANK)
    case.read(400, gz.REG_EPOCH, 1, 0xFFFFFFFF)
    case.read(401, gz.REG_COMMIT_ERROR, 0, 0xFFFFFFFF)
    case.update(1000, 1, 3, 10_000, 10, 10_010, 10)
    case.update(1020, 2, 3, 10_000, 20, 10_010, 10)


@case(NBBO, "rules")
def counters_rejects_drops(case):
    stored, dropped = held_pool(case, {}, [5, 6], 50, 20)
    for k in range(5):
        case.update(300 + 10 * k, 9, case.num_symbols + k, 10_000, 1, 10_001, 1)
        case.update(300 + 10 * k, 10, 3000 + k, 10_001, 1, 10_000, 1)
    case.heartbeat(400, 9)
    expect_held(case, [5, 6], stored, dropped)
    for venue, accepted in ((9, 1), (10, 0)):
        base = gz.COUNTER_BASE + gz.COUNTER_STRIDE * venue
        case.regs.append((base + gz.CNT_ACCEPTED, accepted))


@case(NBBO, "exact")
def counter_clear(case):
    for k in range(6):
        for venue in (1, 3, 5):
            case.update(20 + 200 * k + venue, venue, 10 + venue, 10_000 + k, 10, 10_010, 10)
    case.update(1300, 3, case.num_symbols, 10_000, 10, 10_010, 10)
    case.update(1320, 5, 15, 10_001, 10, 10_000, 10)
    case.write(1500, gz.REG_COUNTER_CLEAR, 0x000A)
    case.write(1510, gz.REG_COUNTER_CLEAR, 0x0020, strb=0x2)
    for k in range(3):
        for venue in (1, 3, 5):
            case.update(1700 + 200 * k + venue, venue, 10 + venue, 10_100 + k, 10, 10_110, 10)


# Montage

@case(BOTH, "exact")
def montage_equal_prices(case):
    for venue, size in ((1, 10), (4, 20), (7, 30)):
        case.update(20 + venue, venue, 500, 10_000, size, 10_010, size * 2)
    case.update(60, 9, 500, 9_999, 40, 10_010, 5)
    case.update(100, 4, 500, 9_999, 20, 10_011, 20)
    case.clear(140, 1, 500)


@case(BOTH, "exact")
def montage_more_than_five(case):
    for venue in range(9):
        case.update(20 + venue, venue, 510, 10_000 - venue, 10 + venue, 10_010 + venue % 7, 5 + venue)
    case.update(100, 12, 510, 9_999, 7, 10_012, 9)
    case.clear(140, 0, 510)
    case.update(180, 13, 510, 9_900, 1, 10_100, 1)


@case(BOTH, "exact")
def montage_fewer_than_five(case):
    case.update(20, 2, 520, 10_000, 10, 10_010, 10)
    case.update(21, 3, 520, 9_998, 10, 10_012, 10)
    case.update(22, 4, 520, 9_998, 10, 10_013, 10)
    case.clear(100, 2, 520)


@case(BOTH, "exact")
def montage_one_side_empty(case):
    case.update(20, 2, 530, 10_000, 10, 10_010, 0)
    case.update(21, 3, 530, 9_998, 10, 10_012, 0)
    case.update(60, 4, 531, 0, 0, 10_013, 10)
    case.update(100, 3, 530, 9_998, 0, 10_012, 7)


@case(BOTH, "exact")
def montage_halted_same_price(case):
    case.write(0, gz.REG_HALT, 1 << 2)
    case.update(200, 2, 540, 10_000, 10, 10_010, 10)
    case.update(201, 5, 540, 10_000, 20, 10_010, 20)
    case.update(240, 2, 540, 10_002, 10, 10_008, 10)
    case.update(280, 7, 540, 10_001, 30, 10_009, 30)
    case.clear(320, 5, 540)


# Flooding venue beside conforming ones

@case(BOTH, "rules")
def egress_drain_phases(case):
    # Offer a little less than each TREADY pattern drains, so that the egress FIFO often runs
    # out of stored beats in the cycle a new beat reaches it
    rng = case.rng
    loads = []
    cycle = 100
    for high, low in ((3, 1), (5, 3), (7, 1), (2, 1), (4, 1), (1, 1), (3, 2), (9, 1), (5, 2), (2, 3), (1, 2)):
        period = high + low
        for fraction in (0.8, 0.95):
            stop = cycle + period * (1000 // period)
            case.ready_pattern(cycle, stop, high, low)
            loads.append((cycle, stop, fraction * high / period))
            cycle = stop

    # Build short backlogs behind lows of random length
    for longest, load in ((40, 0.15), (12, 0.35)):
        stop = cycle + 6000
        while cycle < stop:
            low = rng.randint(1, longest)
            high = rng.randint(1, 8)
            case.ready(cycle, 0)
            case.ready(cycle + low, 1)
            loads.append((cycle, cycle + low + high, load))
            cycle += low + high
    case.ready(cycle, 1)

    # Send on each venue's own symbols, so that every stored record publishes
    index = [0] * gz.NUM_VENUES
    for start, stop, load in loads:
        for offered in range(start, stop):
            for venue in range(gz.NUM_VENUES):
                if rng.random() < load / gz.NUM_VENUES:
                    k = index[venue]
                    index[venue] += 1
                    case.update(offered, venue, 256 * venue + k % 256, 10_000 + k % 5000, 1 + k % 1000,
                                20_000 + k % 5000, 1 + k % 1000)
    case.read_counters(cycle + 1000)
    case.checks.append("FINAL")


def flood(case, venue, start, stop, symbols, first_symbol):
    """One record per cycle, each raising its symbol's prices so that every stored one publishes."""
    for k, cycle in enumerate(range(start, stop)):
        case.update(cycle, venue, first_symbol + k % symbols, 10_000 + k, 1 + k % 900,
                    30_000 + k, 1 + k % 900)


@case(BOTH, "rules")
def pool_flood_pairs(case):
    case.configure(0, share={0: 4}, pool_limit={0: 512})
    # Hold egress at first so that venue 0 starts with a full overflow path
    case.ready(0, 0)
    case.ready(800, 1)
    pairs = 240
    cycle = 1000
    offsets = (1, -1, 1, -1, 0, 2, -2, 1, -1, 3, -3)
    for k in range(pairs):
        offset = offsets[k % len(offsets)]
        first = cycle + max(0, -offset)
        symbol = 100 + k
        # Venue 8 wins the bid and venue 1 the ask, so both ops publish in either order
        case.update(first, 1, symbol, 9_990, 10, 10_005, 10)
        case.update(first + offset, 8, symbol, 10_000, 20, 10_008, 20)
        cycle += 47 + k % 13
    flood(case, 0, 100, cycle + 200, 2048, 4096)
    case.read_counters(cycle + 1500)
    case.checks.append("CONFORMING 0102")
    case.checks.append("EVERY 0103")
    case.checks.append("NODROP 0102")
    case.checks.append("FINAL")


REFILL_VENUE = 3
REFILL_CONFORMING = (2, 9, 12)
REFILL_FILLERS = (4, 5, 6, 7, 8, 10, 11, 13, 14, 15)


@case(BOTH, "rules")
def refill_released_late(case):
    # The backlogged venue holds credit tokens only, so that its last refilled
    # entries would keep their old stamps as keys if they were keyed by the
    # state of the overflow path at release.
    share = {v: 0 for v in range(gz.NUM_VENUES)}
    share[REFILL_VENUE] = 160
    for venue in REFILL_CONFORMING:
        share[venue] = 20
    case.configure(0, share=share, credit_max={REFILL_VENUE: 16})

    for episode in range(6):
        base = 200 + 1500 * episode
        symbol = 1000 + 400 * episode

        # Hold egress and fill its path from venues that take spare slots only
        case.ready(base, 0)
        for k in range(8):
            for venue in REFILL_FILLERS:
                case.update(base + 20 + k, venue, symbol, 10_000 + k, 10, 10_010, 10)
                symbol += 1

        # Store a backlog that spills into the pool and refills once egress runs
        pooled = 2 + episode
        for k in range(gz.RESERVED_DEPTH + pooled):
            case.update(base + 150 + k, REFILL_VENUE, symbol, 10_000 + k, 20, 10_100, 20)
            symbol += 1
        case.ready(base + 300, 1)

        # Offer conforming entries, younger than the backlog, through its drain
        for venue_index, venue in enumerate(REFILL_CONFORMING):
            for cycle in range(base + 305 + episode + 5 * venue_index, base + 1400, 16):
                case.update(cycle, venue, symbol, 10_000, 30, 10_010, 30)
                symbol += 1

    case.read_counters(200 + 1500 * 6 + 300)
    conforming = sum(1 << v for v in REFILL_CONFORMING)
    case.checks.append("CONFORMING %04x" % conforming)
    case.checks.append("EVERY %04x" % (conforming | 1 << REFILL_VENUE))
    case.checks.append("NODROP")
    case.checks.append("FINAL")


@case(BOTH, "rules")
def isolation_during_sweep(case):
    isolation(case, True)
    case.configure(5_000, mask=0x7FFF, tie_rule=gz.TIE_TIME_RANK)
    case.configure(12_000, mask=0xFFFF)
    case.read_status_every(4_000, 20_000, 400)
    # Run on until the last sweep has covered every symbol
    case.read_counters(12_000 + 70_000)
    case.checks.append("NODROP fffe")
    case.checks.append("FINAL")


@case(BOTH, "rules")
def pool_fill_running(case):
    case.configure(0, pool_limit={0: 512})
    start, stop = 200, 12_200
    venue_streams(case, case.rng, range(1, gz.NUM_VENUES), start, stop, 0.02, sizes=500)
    flood(case, 0, start, stop, 4096, 4096)
    case.read_counters(stop + 1500)
    case.checks.append("CONFORMING fffe")
    case.checks.append("EVERY ffff")
    case.checks.append("NODROP fffe")
    case.checks.append("FINAL")


# Operations that meet on one symbol

@case(BOTH, "exact")
def undo_within_pipeline(case):
    cycle = 100
    for repeat in range(3):
        for delta in range(8):
            # A raises venue 1's size and B moves the same size off venue 2, which restores the montage level
            symbol = 600 + 8 * repeat + delta
            case.update(cycle, 1, symbol, 10_000, 10, 10_010, 10)
            case.update(cycle + 1, 2, symbol, 10_000, 20, 10_010, 20)
            case.update(cycle + 40, 1, symbol, 10_000, 15, 10_010, 10)
            case.update(cycle + 40 + delta, 2, symbol, 10_000, 15, 10_010, 20)

            # B leaves the result that A made, so its beat must be suppressed
            symbol = 700 + 8 * repeat + delta
            case.update(cycle + 80, 1, symbol, 10_000, 10, 10_010, 10)
            case.update(cycle + 81, 3, symbol, 9_999, 5, 10_011, 5)
            case.update(cycle + 120, 1, symbol, 10_001, 10, 10_010, 10)
            case.update(cycle + 120 + delta, 2, symbol, 9_990, 5, 10_020, 5)

            # A clears the winner and B brings back its prices and sizes from another venue
            symbol = 800 + 8 * repeat + delta
            case.update(cycle + 160, 1, symbol, 10_000, 10, 10_010, 10)
            case.update(cycle + 161, 3, symbol, 9_999, 5, 10_011, 5)
            case.clear(cycle + 200, 1, symbol)
            case.update(cycle + 200 + delta, 2, symbol, 10_000, 10, 10_010, 10)
            cycle += 240


@case(BOTH, "exact")
def same_symbol_alignments(case):
    rng = case.rng
    cycle = 100
    groups = []
    for delta in range(9):
        for venues in ((1, 2), (2, 1), (4, 12), (12, 4)):
            groups.append([(venues[0], 0), (venues[1], delta)])
    for first in range(9):
        for second in range(9):
            venues = rng.sample(range(gz.NUM_VENUES), 3)
            groups.append([(venues[0], 0), (venues[1], first), (venues[2], first + second)])
    for delta in range(9):
        order = rng.sample(range(gz.NUM_VENUES), gz.NUM_VENUES)
        groups.append([(venue, delta * k) for k, venue in enumerate(order)])
    for number, group in enumerate(groups):
        symbol = 900 + number % 4
        for venue, offset in group:
            # Keep prices within a few ticks so that sizes, times and ranks decide often
            bid = 10_000 + rng.randrange(-2, 3)
            if rng.random() < 0.15:
                case.clear(cycle + offset, venue, symbol)
            else:
                case.update(cycle + offset, venue, symbol, bid, rng.choice((10, 20, 30)),
                            bid + rng.randrange(1, 4), rng.choice((10, 20, 30)))
        cycle += max(offset for _, offset in group) + 60


# Reset under traffic

@case(BOTH, "rules")
def reset_mid_traffic(case):
    case.configure(0, share={0: 10}, mask=0xBFFF, tie_rule=gz.TIE_TIME_RANK, pool_limit={3: 100})
    case.write(40, gz.REG_HALT, 1 << 5)
    case.ready_random(100, 40, 5)
    for cycle in range(100, 2000):
        for venue in range(gz.NUM_VENUES):
            if case.rng.random() < 0.1:
                case.random_quote(cycle, venue, case.rng.randrange(64))
    # Cut off a held egress port with the pool in use
    case.ready(1700, 0)
    case.reset(2000, 5)

    # Access every port in the first cycle, then traffic the model can order
    case.ready(0, 1)
    case.sequence = [1 + v for v in range(gz.NUM_VENUES)]
    for venue in range(gz.NUM_VENUES):
        case.update(0, venue, 10 + venue, 10_000 + venue, 10, 10_020, 10)
    case.read(0, gz.REG_EPOCH, 0, 0xFFFFFFFF)
    case.read(1, gz.REG_HALT, 0, 0xFFFFFFFF)
    case.read(2, gz.ACTIVE_BASE + gz.CFG_MASK, 0xFFFF, 0xFFFFFFFF)
    case.read(3, gz.ACTIVE_BASE + gz.CFG_TIE, 0, 0xFFFFFFFF)
    case.read(4, gz.SHADOW_BASE + gz.CFG_SHARE, 14, 0xFFFFFFFF)
    case.read(5, gz.ACTIVE_BASE + gz.CFG_POOL + 12, 32, 0xFFFFFFFF)
    conforming_quotes(case, 50, 3000, 32, 6)
    check_conforming(case)
    case.read_counters(3300)
    case.checks.append("CONFORMING ffff")
    case.checks.append("EXACT")
    case.checks.append("NODROP ffff")
    case.checks.append("FINAL")


# Epochs across commits

@case(BOTH, "rules")
def epoch_mask_tie_commits(case):
    for venue in range(2, 10):
        for symbol in range(48):
            case.update(20 + 48 * (venue - 2) + symbol, venue, symbol, 10_000, 10 * (venue % 3 + 1),
                        10_004, 10 * (venue % 2 + 1))
    for venue in range(1, 13):
        for cycle in bucket_arrivals(case.rng, 600, 9_000, 0.04):
            # Equal prices and sizes from several venues make the tie rule decide
            bid = 10_000 + case.rng.randrange(-1, 2)
            case.update(cycle, venue, case.rng.randrange(48), bid, case.rng.choice((10, 20)),
                        bid + case.rng.randrange(2, 5), case.rng.choice((10, 20)))
    case.ready_random(1_500, 60, 3)
    case.ready(6_000, 1)
    first = 2_000
    second = case.configure(first, mask=0xFFFF & ~(1 << 3 | 1 << 7), tie_rule=gz.TIE_TIME_RANK) + 20
    third = case.configure(second, mask=0xFFFF & ~(1 << 5), tie_rule=gz.TIE_SIZE_TIME_RANK) + 2_500
    case.configure(third, mask=0xFFFF & ~(1 << 2 | 1 << 3), tie_rule=gz.TIE_TIME_RANK)
    for start in (first - 10, third - 10):
        for cycle in range(start, start + 700, 3):
            case.read(cycle, gz.REG_STATUS)
    case.read_status_every(first + 700, 9_000, 200)
    case.read_counters(9_300)
    case.checks.append("FINAL")


# Winners and ties

@case(BOTH, "exact")
def every_venue_wins(case):
    cycle = 100
    for venue in range(gz.NUM_VENUES):
        symbol = 1100 + venue
        rivals = ((venue + 5) % gz.NUM_VENUES, (venue + 11) % gz.NUM_VENUES)

        # Take the bid, then both sides
        for rival in rivals:
            case.update(cycle, rival, symbol, 10_000, 40, 10_010, 40)
            cycle += 2
        case.update(cycle + 20, venue, symbol, 10_001, 30, 10_012, 30)
        case.update(cycle + 40, venue, symbol, 10_001, 30, 10_009, 30)

        # Hand the bid back
        case.update(cycle + 60, rivals[1], symbol, 10_002, 40, 10_010, 40)
        cycle += 80


def root_ties(case, tie_rule):
    # Rank the upper venues first, so that a rank decision differs from the venue fallback.
    # Venues 1 and 14 get the best ranks, so that only time can make venue 14 win its tie.
    rank = {v: gz.NUM_VENUES - 1 - v for v in range(gz.NUM_VENUES)}
    rank[7] = rank[8] = 7
    rank[1] = 0
    rank[14] = 1
    case.configure(0, tie_rule=tie_rule, rank=rank)

    # Decide by size
    case.update(200, 3, 1200, 10_000, 100, 10_005, 300)
    case.update(204, 12, 1200, 10_000, 200, 10_005, 150)

    # Decide by time
    case.update(240, 14, 1201, 10_000, 100, 10_005, 100)
    case.update(244, 1, 1201, 10_000, 100, 10_005, 100)

    # Decide a full tie by rank
    case.update(280, 0, 1202, 10_000, 100, 10_005, 100)
    case.update(280, 15, 1202, 10_000, 100, 10_005, 100)

    # Decide by rank or size
    case.update(320, 2, 1203, 10_000, 300, 10_005, 300)
    case.update(320, 13, 1203, 10_000, 100, 10_005, 100)

    # Fall back to the venue
    case.update(360, 7, 1204, 10_000, 100, 10_005, 100)
    case.update(360, 8, 1204, 10_000, 100, 10_005, 100)

    # Clear one venue of each tie, then quote it again
    for cycle, venue, symbol in ((400, 12, 1200), (420, 14, 1201), (440, 15, 1202), (460, 8, 1204)):
        case.clear(cycle, venue, symbol)
        case.update(cycle + 100, venue, symbol, 10_000, 100, 10_005, 100)


@case(NBBO, "exact")
def tie_at_root_size_time(case):
    root_ties(case, gz.TIE_SIZE_TIME_RANK)


@case(NBBO, "exact")
def tie_at_root_time(case):
    root_ties(case, gz.TIE_TIME_RANK)


@case(BOTH, "exact")
def winner_zero_sizes(case):
    case.update(20, 4, 1250, 10_000, 10, 10_010, 10)
    case.update(21, 9, 1250, 10_001, 20, 10_008, 20)

    # Zero the winner's sides
    case.update(100, 9, 1250, 10_001, 0, 10_008, 20)
    case.update(140, 9, 1250, 10_001, 0, 10_008, 0)
    case.update(180, 4, 1250, 10_000, 0, 10_010, 0)
    case.update(220, 9, 1250, 10_001, 20, 10_008, 20)


@case(BOTH, "exact")
def extreme_fields(case):
    top = (1 << 32) - 1
    most = (1 << 24) - 1

    # Sum 16 of the largest sizes
    for venue in range(gz.NUM_VENUES):
        case.update(20 + venue, venue, 1600, top - 1, most, top, most)

    # Lock at price zero
    case.update(100, 3, 1601, 0, 1, 1, 1)
    case.update(120, 4, 1601, 0, 0, 0, 5)
    case.clear(160, 3, 1601)

    # Tie at the largest prices
    case.update(200, 9, 1602, top - 1, 1, top, 1)
    case.update(220, 10, 1602, 1, most, top, most)
    case.update(240, 11, 1602, 1, 1, 2, 1)
    case.clear(280, 9, 1602)


@case(BOTH, "exact")
def same_symbol_far(case):
    # Space ops 9 to 24 cycles apart
    cycle = 100
    for delta in range(9, 25):
        for venues in ((1, 2), (13, 6)):
            symbol = 1320 + delta % 4
            case.update(cycle, venues[0], symbol, 10_000, 10 + delta, 10_010, 10)
            case.update(cycle + delta, venues[1], symbol, 10_000, 10 + delta, 10_009, 20 + delta)
            cycle += delta + 60
        for k, venue in enumerate((3, 9, 14, 4)):
            case.update(cycle + delta * k, venue, 1330, 10_000 + k, 10, 10_010 - k, 10)
        cycle += 4 * delta + 60


# Ingress checks in one run

@case(BOTH, "exact")
def ingress_checks(case):
    # Reject each reason once
    case.update(20, 5, case.num_symbols, 10_000, 10, 10_010, 10)
    case.update(40, 4, 1300, 10_001, 10, 10_000, 10)
    case.update(60, 2, 1301, 10_000, 10, 10_010, 10, sequence=5)
    case.update(80, 2, 1301, 10_001, 10, 10_010, 10, sequence=6)
    case.update(100, 2, 1301, 10_009, 10, 10_010, 10, sequence=4)

    # Mark a sequence gap
    case.update(120, 1, 1302, 10_000, 10, 10_010, 10, sequence=10)
    case.update(140, 1, 1302, 10_000, 10, 10_010, 10, sequence=12)
    case.read(200, gz.REG_GAP, 0x2, 0xFFFFFFFF)
    case.write(210, gz.REG_GAP, 0x2)

    # Send heartbeats with fields
    case.heartbeat(240, 6, sequence=77, symbol=1303, bid_price=10_001, bid_size=5, ask_price=10_000,
                   ask_size=5)
    case.beat(260, 6, gz.encode_record(1303, 0, clear=True, heartbeat=True))
    case.update(280, 6, 1303, 10_000, 10, 10_010, 10, sequence=1)

    # Restart through RESYNC
    case.update(300, 3, 1304, 10_000, 10, 10_010, 10, sequence=100)
    case.update(320, 3, 1304, 10_001, 10, 10_010, 10, sequence=1)
    case.write(400, gz.REG_RESYNC, 0x8)
    case.read(450, gz.REG_RESYNC, 0x8, 0xFFFFFFFF)

    # Keep the request past a heartbeat
    case.heartbeat(470, 3, sequence=1)
    case.read(490, gz.REG_RESYNC, 0x8, 0xFFFFFFFF)
    case.update(500, 3, 1304, 10_002, 10, 10_010, 10, sequence=1)
    case.update(520, 3, 1304, 10_003, 10, 10_010, 10, sequence=2)
    case.read(600, gz.REG_RESYNC, 0x0, 0xFFFFFFFF)

    # Take the request with a rejected record
    case.update(700, 9, 1305, 10_000, 10, 10_010, 10, sequence=50)
    case.write(720, gz.REG_RESYNC, 1 << 9)
    case.update(800, 9, case.num_symbols + 1, 10_000, 10, 10_010, 10, sequence=5)
    case.update(820, 9, 1305, 10_001, 10, 10_010, 10, sequence=7)
    case.read(900, gz.REG_GAP, 1 << 9, 0xFFFFFFFF)

    # Clear GAP through its byte strobes
    case.write(950, gz.REG_GAP, 0xFFFF, strb=0x1)
    case.read(1000, gz.REG_GAP, 1 << 9, 0xFFFFFFFF)
    case.write(1050, gz.REG_GAP, 0xFFFF, strb=0x2)
    case.read(1100, gz.REG_GAP, 0, 0xFFFFFFFF)


# Credit, pool and egress corners

def fill_egress_path(case, start, count=150):
    """Hold egress and let venue 0 fill the egress path with beats that publish."""
    case.ready(0, 0)
    for k in range(count):
        case.update(start + k, 0, k, 10_000, 1 + k, 10_010, 1)


@case(BOTH, "rules")
def spare_slot_service(case):
    # Venue 2 pays its one credit for its first record and then takes spare slots only.
    # Venue 3 has a cap of zero, so it never holds a credit.
    case.configure(0, share={2: 0}, credit_max={2: 1, 3: 0})
    conforming = 0xFFFF & ~(1 << 2 | 1 << 3)
    for k in range(24):
        case.update(300 + k, 2, 1400 + k, 10_000 + k, 10, 10_100 + k, 10)
    for k in range(8):
        case.update(302 + 2 * k, 3, 1440 + k, 10_000 + k, 10, 10_100 + k, 10)

    # Add competing credit tokens
    for venue in range(4, 12):
        for k in range(6):
            case.update(300 + 3 * k + venue % 3, venue, 1500 + 8 * venue + k, 10_000 + k, 10, 10_100, 10)

    # Send from venue 2 alone
    for k in range(12):
        case.update(2000 + k, 2, 1700 + k, 10_000 + k, 10, 10_100 + k, 10)
    case.read_counters(2400)
    case.checks.append("CONFORMING %04x" % conforming)
    case.checks.append("EVERY ffff")
    case.checks.append("NODROP")
    case.checks.append("FINAL")


@case(BOTH, "rules")
def spill_contention(case):
    fill_egress_path(case, 100)
    senders = range(1, gz.NUM_VENUES)

    # Spill from every venue at once
    for k in range(gz.RESERVED_DEPTH):
        for venue in senders:
            case.update(400 + k, venue, 2048 + 64 * venue + k, 10_000, 1 + k, 10_010, 1)
    for round_number in range(8):
        for venue in senders:
            k = gz.RESERVED_DEPTH + round_number
            case.update(600 + 20 * round_number, venue, 2048 + 64 * venue + k, 10_000, 1 + k, 10_010, 1)

    # Send three more while every spill register waits. With one pool write slot per cycle,
    # at most four of these 45 find their spill register written, and the rest are dropped.
    for k in range(4):
        for venue in senders:
            index = gz.RESERVED_DEPTH + 8 + k
            case.update(800 + k, venue, 2048 + 64 * venue + index, 10_000, 1 + index, 10_010, 1)
    case.read_counters(900)
    case.ready(1000, 1)

    # Send the gap-marked records
    for venue in senders:
        case.update(2000 + venue, venue, 2048 + 64 * venue + 40, 10_000, 100, 10_010, 1)
    case.read_counters(2300)
    case.checks.append("EVERY fffe")
    case.checks.append("DROPSUM fffe 41 45")
    case.checks.append("FINAL")


@case(BOTH, "rules")
def spill_round_robin(case):
    # Venues 1 to 14 spill in every cycle and venue 15 once in 17 cycles. Round-robin pool
    # write slots serve venue 15 within 16 cycles, so it never drops while the pool has room.
    limits = {v: 30 for v in range(1, 15)}
    limits[0] = 0
    limits[15] = 100
    case.configure(0, pool_limit=limits)
    fill_egress_path(case, 100)
    index = [0] * gz.NUM_VENUES

    def send(cycle, venue):
        case.update(cycle, venue, 2048 + 420 * (venue - 1) + index[venue], 10_000, 1, 10_010, 1)
        index[venue] += 1

    for k in range(gz.RESERVED_DEPTH):
        for venue in range(1, gz.NUM_VENUES):
            send(400 + k, venue)
    for cycle in range(600, 1000):
        for venue in range(1, 15):
            send(cycle, venue)
        if (cycle - 600) % 17 == 0:
            send(cycle, 15)
    case.read_counters(1100)
    case.ready(1200, 1)
    case.read_counters(2500)
    case.checks.append("DROPS 15 0")
    case.checks.append("EVERY fffe")
    case.checks.append("FINAL")


@case(BOTH, "rules")
def pool_drain_steps(case):
    # Fill the egress path and pool share
    case.ready(0, 0)
    index = 0
    for cycle in range(100, 240):
        case.update(cycle, 3, 3000 + index, 10_000, 1 + index, 10_010, 1)
        index += 1

    # Skip one arrival in eleven while egress drains, so the pool list shortens by one entry
    # at each step and stays at every length down to zero for ten cycles
    case.ready(400, 1)
    for cycle in range(400, 400 + 11 * 40):
        if (cycle - 400) % 11 != 10:
            case.update(cycle, 3, 3000 + index, 10_000, 1 + index % 900, 10_010, 1)
            index += 1
    case.read_counters(1200)
    case.checks.append("EVERY 0008")
    case.checks.append("FINAL")


@case(BOTH, "rules")
def egress_credit_stop(case):
    # Stop issue with suppressed ops waiting
    case.ready(0, 0)
    for venue in range(1, 5):
        for k in range(40):
            cycle = 100 + 4 * k + venue
            symbol = 1800 + 16 * venue + k // 2
            case.update(cycle, venue, symbol, 10_000 + k // 2, 10, 10_100, 10)

    # Free one beat at a time
    case.ready_pattern(600, 700, 1, 4)
    case.ready(900, 1)
    case.read_counters(1300)
    case.checks.append("NODROP")
    case.checks.append("FINAL")


@case(BOTH, "rules")
def pool_full_release(case):
    # Fill the whole pool
    limits = {v: 100 for v in range(1, gz.NUM_VENUES)}
    limits[0] = 0
    case.configure(0, pool_limit=limits)
    fill_egress_path(case, 100)
    senders = range(1, gz.NUM_VENUES)
    index = [0] * gz.NUM_VENUES
    for k in range(60):
        for slot, venue in enumerate(senders):
            case.update(600 + 20 * k + slot, venue, 2048 + 400 * (venue - 1) + index[venue], 10_000, 1,
                        10_010, 1)
            index[venue] += 1

    # Keep it full past the release
    case.ready(1900, 1)
    for cycle in range(1900, 2900):
        for venue in {1 + cycle % 15, 1 + (cycle + 7) % 15} if cycle % 3 else {1 + cycle % 15}:
            case.update(cycle, venue, 2048 + 400 * (venue - 1) + index[venue], 10_000, 1, 10_010, 1)
            index[venue] += 1
    case.read_counters(4000)
    case.checks.append("EVERY fffe")
    case.checks.append("FINAL")


@case(BOTH, "rules")
def pool_limit_lowered(case):
    # Park 20 entries, then lower the limit to 4
    fill_egress_path(case, 100)
    for k in range(36):
        case.update(600 + 20 * k, 5, 4000 + k, 10_000, 1 + k, 10_010, 1)
    case.configure(1400, pool_limit={5: 4})
    for k in range(10):
        case.update(1500 + 20 * k, 5, 4100 + k, 10_000, 1 + k, 10_010, 1)
    case.read_counters(1800)
    case.ready(2000, 1)
    case.update(3000, 5, 4200, 10_000, 1, 10_010, 1)
    case.read_counters(3300)
    base = gz.COUNTER_BASE + gz.COUNTER_STRIDE * 5
    case.regs += [(base + gz.CNT_ACCEPTED, 37), (base + gz.CNT_DROPPED, 10), (base + gz.CNT_MAX_DEPTH, 36)]
    case.checks.append("DROPS 5 10")
    case.checks.append("EVERY 0020")
    case.checks.append("FINAL")


@case(BOTH, "rules")
def stale_refresh_by_drop(case):
    # Keep venue 7 fresh by drops
    timeout = 4000
    case.configure(0, stale_timeout=timeout)
    fill_egress_path(case, 100)

    # Check that every venue starts fresh from the last init op
    for cycle in (40, 90):
        case.read(cycle, gz.REG_STALE, 0x0000, 0xFFFF)
    send_heartbeats(case, 300, 7000, 500, silent=7)
    for k in range(60):
        case.update(300 + 5 * k, 7, 4300 + k, 10_000, 1 + k, 10_010, 1)
    for k in range(12):
        case.update(1000 + 500 * k, 7, 4400 + k, 10_000, 1 + k, 10_010, 1)
    for cycle in range(1100, 7000, 250):
        case.read(cycle, gz.REG_STALE, 0x0000, 0x0080)
    case.ready(7000, 1)
    case.read_counters(7500)
    case.configure(7600, stale_timeout=0)
    case.checks.append("EVERY 0080")


@case(BOTH, "rules")
def random_everything(case):
    rng = case.rng
    stop = 14_000
    rates = [0.5] + [rng.choice((0.01, 0.03, 0.06)) for _ in range(1, gz.NUM_VENUES)]
    quiet = 12
    restart = 6
    restarted = False
    for cycle in range(100, stop):
        for venue in range(gz.NUM_VENUES):
            if venue == 0 and not 3_000 <= cycle < 5_000 and not 9_000 <= cycle < 10_000:
                continue
            if venue == quiet and cycle >= 3_000:
                continue

            # Keep venue 6 quiet around its RESYNC, because the expected REJECTED count takes the
            # request from 50 cycles after the write.
            if venue == restart and 7_250 <= cycle < 7_400:
                continue
            if rng.random() >= rates[venue]:
                continue
            symbol = rng.randrange(96)
            kind = rng.random()

            # Restart venue 6's numbering
            if venue == restart and cycle >= 7_000 and not restarted:
                case.sequence[venue] = 1
                restarted = True
            if kind < 0.05:
                case.heartbeat(cycle, venue)
            elif kind < 0.13:
                case.clear(cycle, venue, symbol)
            elif kind < 0.16:
                case.update(cycle, venue, case.num_symbols + symbol, 10_000, 10, 10_010, 10)
            elif kind < 0.19:
                case.update(cycle, venue, symbol, 10_010, 10, 10_000, 10)
            elif kind < 0.22:
                case.beat(cycle, venue, gz.encode_record(symbol, case.sequence[venue] - 2, 10_000, 10_010, 10, 10))
            elif kind < 0.25:
                case.sequence[venue] += 2
                case.random_quote(cycle, venue, symbol, spread=6)
            else:
                case.random_quote(cycle, venue, symbol, spread=6)
    case.write(7_300, gz.REG_RESYNC, 1 << restart)
    case.heartbeat(stop + 100, quiet)

    # Add backpressure, halts and commits
    case.ready_random(2_000, 60, rng.randrange(1000))
    case.ready(6_000, 1)
    case.ready_random(9_000, 30, rng.randrange(1000))
    case.ready(9_600, 1)
    for cycle in (1_500, 4_200, 8_800):
        case.write(cycle, gz.REG_HALT, 1 << rng.randrange(1, 16) | 1 << rng.randrange(1, 16))
    case.write(11_000, gz.REG_HALT, 0)
    for cycle in (2_500, 5_500, 5_530, 10_500):
        shares = [rng.randrange(0, 15) for _ in range(gz.NUM_VENUES)]
        rank = list(range(gz.NUM_VENUES))
        rng.shuffle(rank)
        case.configure(cycle, mask=0xFFFF & ~(1 << rng.randrange(16)), tie_rule=rng.randrange(2),
                       rank=dict(enumerate(rank)), share=dict(enumerate(shares)),
                       stale_timeout=20_000 if cycle >= 5_500 else 0)
    case.configure(12_000, share={0: 200}, commit=True)
    case.read_status_every(1_000, stop, 300)
    case.read_counters(stop + 500)
    case.configure(stop + 600, stale_timeout=0, share={0: 14})
    case.checks.append("FINAL")


@case(BOTH, "rules")
def two_floods(case):
    # Flood from venues 0 and 8, one on each side of the tree root
    share = {v: 8 for v in range(gz.NUM_VENUES)}
    share[0] = share[8] = 60
    case.configure(0, share=share)
    conforming = 0xFFFF & ~(1 << 0 | 1 << 8)
    start, stop = 300, 10_300
    venues = [venue for venue in range(gz.NUM_VENUES) if conforming >> venue & 1]
    venue_streams(case, case.rng, venues, start, stop, 0.3 / 14, share=8)
    for flooder in (0, 8):
        for k, cycle in enumerate(range(start, stop)):
            case.update(cycle, flooder, 4096 + 2048 * (flooder // 8) + k % 2048, 10_000 + k % 5000,
                        1 + k % 1000, 20_000 + k % 5000, 1 + k % 1000)
    case.read_counters(stop + 500)
    case.checks.append("CONFORMING %04x" % conforming)
    case.checks.append("NODROP %04x" % conforming)


@case(BOTH, "exact")
def time_jumps(case):
    # Jump the time input past 2^15, 2^31 and 2^47 ns while conforming traffic runs, so that
    # stamps on either side of a jump differ in their high bits
    for cycle, delta in ((1_000, (1 << 15) + 3), (2_000, (1 << 31) + 7), (3_000, (1 << 47) + 11)):
        case.jump(cycle, delta)
    conforming_quotes(case, 20, 4000, 24, 4)


@case(BOTH, "rules")
def egress_patterns(case):
    # Toggle TREADY in fixed patterns under a load of about one record a cycle
    start = 100
    for on, off in ((1, 1), (2, 1), (1, 2), (3, 3), (1, 7)):
        case.ready_pattern(start, start + 1200, on, off)
        start += 1200
    case.ready(start, 1)
    for cycle in range(100, start):
        for venue in range(gz.NUM_VENUES):
            if case.rng.random() < 1 / 16:
                case.random_quote(cycle, venue, case.rng.randrange(64), spread=4)
    case.read_counters(start + 1500)
    case.checks.append("FINAL")


@case(BOTH, "rules")
def max_depth_after_clear(case):
    # Clear venue 5's counters while its 30 entries wait, so MAX_DEPTH starts again at 30
    fill_egress_path(case, 100)
    for k in range(30):
        case.update(400 + 2 * k, 5, 4500 + k, 10_000, 1 + k, 10_010, 1)
    address = gz.COUNTER_BASE + gz.COUNTER_STRIDE * 5
    case.read(600, address + gz.CNT_MAX_DEPTH, 30, 0xFFFFFFFF)
    case.read(601, address + gz.CNT_ACCEPTED, 30, 0xFFFFFFFF)
    case.write(700, gz.REG_COUNTER_CLEAR, 1 << 5)
    case.read(720, address + gz.CNT_MAX_DEPTH, 30, 0xFFFFFFFF)
    case.read(721, address + gz.CNT_ACCEPTED, 0, 0xFFFFFFFF)

    # Drain, then check that the maximum stays
    case.ready(900, 1)
    case.read(1500, address + gz.CNT_MAX_DEPTH, 30, 0xFFFFFFFF)
    case.checks.append("FINAL")


@case(BOTH, "rules")
def out_seq_held(case):
    # Read OUT_SEQ while beats wait
    case.ready(0, 0)
    for k in range(20):
        case.update(100 + 3 * k, 1 + k % 4, 1900 + k, 10_000, 10, 10_100, 10)
    case.read(400, gz.REG_OUT_SEQ_LO, 20, 0xFFFFFFFF)
    case.read(401, gz.REG_OUT_SEQ_HI, 0, 0xFFFFFFFF)
    case.ready(500, 1)
    case.read(700, gz.REG_OUT_SEQ_LO, 20, 0xFFFFFFFF)
    case.checks.append("FINAL")


# Sweep restart

@case(BOTH, "rules")
def sweep_restart_reach(case):
    # Rank every symbol's bids as venue 15, then 14, then 13, so that both mask changes change
    # every result
    cycle = 20
    for symbol in range(case.num_symbols):
        for venue, bid in ((15, 20_002), (14, 20_001), (13, 20_000)):
            case.update(cycle, venue, symbol, bid, 5, 20_010 - (15 - venue), 5)
            cycle += 1
    first = cycle + 1000
    second = first + 3000
    case.configure(first, mask=0x7FFF)

    # Restart the running sweep
    case.configure(second, mask=0x3FFF)
    case.read_status_every(first, second + 70_000, 1000)
    case.read_counters(second + 70_000)
    case.checks.append("SWEEP %d 66000" % (second + 1))
    case.checks.append("FINAL")


@case(BOTH, "rules")
def commit_midway_live_symbol(case):
    # Commit again 100 cycles into a running sweep, while live updates follow the sweep op
    # from symbol to symbol
    cycle = populate(case, 15, range(64), 20) + 100
    cycle = populate(case, 14, range(64), cycle) + 300
    first = case.configure(cycle, mask=0x7FFF)
    case.configure(first + 100, mask=0xBFFF)
    for k, live in enumerate(range(first, first + 8 * 64, 2)):
        symbol = min(63, max(0, (live - first) // gz.SWEEP_PERIOD + case.rng.choice((-1, 0, 1, 2))))
        case.random_quote(live, 1 + k % 3, symbol, spread=4)
    case.read_status_every(first, first + 1000, 100)
    case.read_counters(first + 1500)
    case.checks.append("FINAL")


# Conformance at the edges of a backlog

EDGE_VENUE = 3
EDGE_CONFORMING = (2, 9, 12)
EDGE_FILLERS = (4, 5, 6, 7, 8, 10, 11, 13, 14, 15)


class Symbols:
    def __init__(self, first):
        self.next = first

    def take(self):
        self.next += 1
        return self.next - 1


def edge_setup(case):
    # Fillers and the backlogged venue get credit tokens only, so that their bursts hold
    # the grant order against the backlog instead of taking spare slots
    share = {v: 0 for v in range(gz.NUM_VENUES)}
    share[EDGE_VENUE] = 120
    for venue in EDGE_CONFORMING:
        share[venue] = 4
    for venue in EDGE_FILLERS:
        share[venue] = 9
    credit = {v: 16 for v in EDGE_FILLERS + (EDGE_VENUE,)}
    case.configure(0, share=share, credit_max=credit)


def edge_burst(case, symbols, start, count):
    for venue in EDGE_FILLERS:
        for k in range(count):
            case.update(start + k, venue, symbols.take(), 10_000, 5, 10_020, 5)


def edge_flood(case, symbols, start, count):
    for k in range(count):
        case.update(start + k, EDGE_VENUE, symbols.take(), 10_001, 7, 10_019, 7)


def edge_checks(case, last):
    for venue in EDGE_CONFORMING + EDGE_FILLERS:
        case.checks.append("SPAN %d 0 %d" % (venue, last))
    case.read_counters(last + 400)
    case.checks.append("EVERY ffff")
    case.checks.append("NODROP")
    case.checks.append("FINAL")
    case.checks.append("TOKENWAIT")


@case(BOTH, "rules")
def refill_fresh_order(case):
    edge_setup(case)
    symbols = Symbols(100)
    plans = [(8, 48, 125), (8, 48, 135), (6, 48, 130), (4, 48, 140), (8, 44, 150), (2, 48, 128),
             (8, 52, 160), (6, 48, 175)]
    for episode, (pooled, second, fresh) in enumerate(plans):
        base = 1000 + 1500 * episode

        # Hold the venue behind a burst so that it spills into the pool
        edge_burst(case, symbols, base, 4)
        edge_flood(case, symbols, base + 4, gz.RESERVED_DEPTH + pooled)

        # Hold its next tokens behind a second burst while the pool refills
        burst = base + second
        edge_burst(case, symbols, burst, 12)

        # Send one fresh entry once the reserved queue has room again, while refilled entries may wait
        first_fresh = burst + fresh
        case.update(first_fresh, EDGE_VENUE, symbols.take(), 10_002, 9, 10_018, 9)
        case.checks.append("SPAN %d %d %d 0" % (EDGE_VENUE, first_fresh, first_fresh))

        # Offer conforming entries stamped just after the fresh ones
        for index, venue in enumerate(EDGE_CONFORMING):
            for k in range(2):
                case.update(first_fresh + 1 + 3 * index + 12 * k, venue, symbols.take(), 10_003, 11, 10_017, 11)
    edge_checks(case, 1000 + 1500 * len(plans))


@case(BOTH, "rules")
def spill_after_accept_order(case):
    edge_setup(case)
    symbols = Symbols(100)
    for episode, pooled in enumerate((4, 8, 12, 16)):
        base = 1000 + 1500 * episode

        # Store a full reserved queue while conforming, then spill behind a burst
        edge_burst(case, symbols, base, 4)
        edge_flood(case, symbols, base + 4, gz.RESERVED_DEPTH + pooled)

        # Claim no count, because the venue can spill before these tokens are released
        case.checks.append("SPAN %d %d %d 0" % (EDGE_VENUE, base + 4, base + 4 + gz.RESERVED_DEPTH - 1))

        # Offer conforming entries younger than the whole flood
        for index, venue in enumerate(EDGE_CONFORMING):
            for k in range(2):
                case.update(base + 30 + 4 * index + 20 * k, venue, symbols.take(), 10_003, 11, 10_017, 11)
    edge_checks(case, 1000 + 1500 * 4)


SPARE_RETURN_CONFORMING = (1, 2, 6, 9, 14)


def spare_return(case, flooders, flood_credit, flood_share):
    share = {v: 0 for v in range(gz.NUM_VENUES)}
    for venue in flooders:
        share[venue] = flood_share
    for venue in SPARE_RETURN_CONFORMING:
        share[venue] = 24
    case.configure(0, share=share, credit_max={v: flood_credit for v in flooders})
    symbols = Symbols(100)
    episodes = 16
    for episode in range(episodes):
        base = 1000 + 800 * episode

        # Hold the floods' spare tokens behind a burst of conforming credit tokens
        for venue in SPARE_RETURN_CONFORMING:
            for k in range(6):
                case.update(base + k, venue, symbols.take(), 10_000, 3, 10_030, 3)
        for venue in flooders:
            for k in range(20):
                case.update(base + k, venue, symbols.take(), 10_001, 4, 10_029, 4)

        # Offer one entry each around the time the spare tokens drain
        for index, venue in enumerate(SPARE_RETURN_CONFORMING):
            case.update(base + 24 + 4 * episode + index, venue, symbols.take(), 10_002, 5, 10_028, 5)
    last = 1000 + 800 * episodes
    for venue in SPARE_RETURN_CONFORMING:
        case.checks.append("SPAN %d 0 %d" % (venue, last))
    case.read_counters(last + 400)
    case.checks.append("EVERY ffff")
    case.checks.append("NODROP %04x" % sum(1 << v for v in SPARE_RETURN_CONFORMING))
    case.checks.append("TOKENWAIT")


@case(BOTH, "rules")
def spare_return_isolation(case):
    spare_return(case, (4,), 4, 64)


@case(BOTH, "rules")
def spare_return_pair(case):
    spare_return(case, (4, 12), 4, 48)


@case(BOTH, "rules")
def spare_return_mixed(case):
    # Draw the shares, caps and flood shapes from the seed
    rng = case.rng
    flooders = rng.choice([(4, 12), (4, 5), (4, 12, 13), (4,)])
    conforming = [v for v in (1, 2, 6, 9, 14) if v not in flooders]
    flood_share = rng.choice((8, 16, 32, 64))
    flood_credit = rng.choice((1, 2, 4, 8, 16))
    left = gz.SHARE_LIMIT - flood_share * len(flooders)
    share = {v: 0 for v in range(gz.NUM_VENUES)}
    for venue in flooders:
        share[venue] = flood_share
    for venue in conforming:
        share[venue] = min(64, left // len(conforming))
    case.configure(0, share=share, credit_max={v: flood_credit for v in flooders})
    symbols = Symbols(100)
    start, stop = 1000, 13_000
    load = rng.choice((0.6, 0.8, 0.95))
    for venue in conforming:
        for cycle in bucket_arrivals(rng, start, stop, load * share[venue] / 256, share=share[venue]):
            case.update(cycle, venue, symbols.take(), 10_000, 3, 10_030, 3)

    # Flood above the share, then offer conforming entries as the flood stops
    cycle = start + 100
    while cycle < stop - 400:
        length = rng.randrange(8, 40)
        for venue in rng.sample(flooders, rng.randrange(1, len(flooders) + 1)):
            for k in range(length):
                if (venue, cycle + k) not in case.beat_cycles:
                    case.update(cycle + k, venue, symbols.take(), 10_001, 4, 10_029, 4)
        offset = rng.randrange(0, 40)
        for index, venue in enumerate(conforming):
            when = cycle + length + offset + 2 * index
            if (venue, when) not in case.beat_cycles:
                case.update(when, venue, symbols.take(), 10_002, 5, 10_028, 5)
        cycle += length + rng.randrange(150, 600)
    # Claim the conforming venues but require no count, because a drawn load near the share
    # can leave some of their entries unconfirmed
    for venue in conforming:
        case.checks.append("SPAN %d 0 %d 0" % (venue, stop))
    case.read_counters(stop + 400)
    case.checks.append("EVERY ffff")
    case.checks.append("NODROP %04x" % sum(1 << v for v in conforming))
    case.checks.append("TOKENWAIT")


BURST_FLOODERS = (0, 3, 4, 5, 7, 8, 10, 11, 12, 13, 15)
BURST_CONFORMING = (1, 2, 6, 9, 14)


@case(BOTH, "rules")
def credit_burst_isolation(case):
    # Flooders start from a full credit cap, so that their first CREDIT_MAX tokens keep
    # their stamps as keys, then go on into spare tokens
    share = {v: 0 for v in range(gz.NUM_VENUES)}
    for venue in BURST_FLOODERS:
        share[venue] = 8
    for venue in BURST_CONFORMING:
        share[venue] = 24
    case.configure(0, share=share, credit_max={v: 16 for v in BURST_FLOODERS})
    symbols = Symbols(100)
    plans = [(2, 6, 24, 16), (3, 0, 24, 16), (4, 0, 18, 17), (6, 0, 18, 17), (8, 0, 18, 17), (11, 0, 17, 16),
             (8, 0, 20, 18), (11, 0, 18, 17), (6, 6, 18, 17), (11, 6, 17, 16)]
    for episode, (count, ahead, length, target) in enumerate(plans):
        base = 1000 + 1500 * episode
        flooders = BURST_FLOODERS[:count]

        # Queue older conforming entries ahead of the floods
        for venue in BURST_CONFORMING:
            for k in range(ahead):
                case.update(base - 8 + k, venue, symbols.take(), 10_000, 3, 10_030, 3)

        # Flood past the credit cap
        for venue in flooders:
            for k in range(length):
                case.update(base + k, venue, symbols.take(), 10_001, 4, 10_029, 4)

        # Offer one conforming entry each, younger than the first sixteen of every flood
        for index, venue in enumerate(BURST_CONFORMING):
            case.update(base + target + index, venue, symbols.take(), 10_002, 5, 10_028, 5)
    last = 1000 + 1500 * len(plans)
    for venue in BURST_CONFORMING:
        case.checks.append("SPAN %d 0 %d" % (venue, last))
    case.read_counters(last + 400)
    case.checks.append("EVERY ffff")
    case.checks.append("NODROP %04x" % sum(1 << v for v in BURST_CONFORMING))
    case.checks.append("TOKENWAIT")


# Venues within the arrival rule behind a full leaf

HELD_LEAF_VENUE = 1
HELD_OLDER_VENUES = (2, 3, 8, 9)
HELD_PROBE_VENUES = (4, 5, 6, 7)
HELD_SYMBOLS = 64
GRANT_LATENCY = 8

# Each episode is (older venues, older entries of each); four older venues are
# needed to hold the tree long enough once venue 1 sends every 6 or 8 cycles
HELD_PAIR_PLAN = [((2, 3), count) for count in range(0, 17, 2)]
HELD_QUAD_PLAN = [((2, 3, 8, 9), count) for count in (4, 8, 12, 16)]


def within_arrival_rule(cycles, share, credit_max):
    """True when every window of n cycles holds at most CREDIT_MAX + (n - 1) * SHARE / 256 arrivals."""
    cycles = sorted(cycles)
    for first in range(len(cycles)):
        for last in range(first, len(cycles)):
            span = cycles[last] - cycles[first]
            if 256 * (last - first + 1) > 256 * credit_max + span * share:
                return False
    return True


def stamp_order_depth(arrivals, busy=None):
    """Most entries each venue holds when entries are issued in stamp order, one a cycle, from the grant stage on.

    busy names the cycles that issue no entry, such as sweep slots.
    """
    pending = sorted(arrivals)
    waiting = []
    held = [0] * gz.NUM_VENUES
    depth = [0] * gz.NUM_VENUES
    k = 0
    cycle = pending[0][0]
    while k < len(pending) or waiting:
        while k < len(pending) and pending[k][0] <= cycle:
            venue = pending[k][1]
            held[venue] += 1
            depth[venue] = max(depth[venue], held[venue])
            heapq.heappush(waiting, pending[k])
            k += 1
        if (busy is None or not busy(cycle)) and waiting and waiting[0][0] + GRANT_LATENCY <= cycle:
            held[heapq.heappop(waiting)[1]] -= 1
        cycle += 1
    return depth


def held_leaf_order(case, period, plan, older_venues=HELD_OLDER_VENUES):
    # Give venue 1 one credit and just the share of its period, so that its
    # balance sits at the cap while its leaf is full
    share = {v: 0 for v in range(gz.NUM_VENUES)}
    share[HELD_LEAF_VENUE] = -(-256 // period)
    for venue in older_venues:
        share[venue] = 16
    for venue in HELD_PROBE_VENUES:
        share[venue] = 8
    credit_max = {HELD_LEAF_VENUE: 1}
    credit_max.update({v: 16 for v in older_venues})
    case.configure(0, share=share, credit_max=credit_max)
    counts = [0] * gz.NUM_VENUES

    def send(cycle, venue):
        count = counts[venue]
        counts[venue] += 1
        case.update(cycle, venue, HELD_SYMBOLS * venue + count % HELD_SYMBOLS, 10_000 + count,
                    1 + count % 1000, 20_000 + count, 1 + count % 1000)

    # Start after the commit's sweep, so that every cycle is a live slot
    for episode, (older_venues, older) in enumerate(plan):
        start = ISOLATION_START + 1000 * episode + 20

        # Queue older credit tokens ahead of venue 1, the last in the cycle before it starts
        for k in range(older):
            for venue in older_venues:
                send(start - older + k, venue)

        # Send from venue 1 at its share
        for cycle in range(start, start + 64, period):
            send(cycle, HELD_LEAF_VENUE)

        # Offer younger entries from other venues, one every 4 cycles, venue 4 at start + 21
        for k in range(12):
            send(start + 13 + 4 * k, HELD_PROBE_VENUES[(k - 2) % len(HELD_PROBE_VENUES)])
        print("gen: episode %d from cycle %d, %d older entries from each of venues %s"
              % (episode, start, older, " ".join(map(str, older_venues))))

    # Claim every venue that keeps to the arrival rule and never waits past its reserved entries
    arrivals = [(e.cycle, e.args[0]) for e in case.events if e.kind == "BEAT"]
    depth = stamp_order_depth(arrivals)
    senders = sorted({venue for _, venue in arrivals})
    conforming = 0
    for venue in senders:
        cycles = [cycle for cycle, v in arrivals if v == venue]
        if within_arrival_rule(cycles, share[venue], credit_max.get(venue, 8)) and depth[venue] <= gz.RESERVED_DEPTH:
            conforming |= 1 << venue
    if conforming != sum(1 << v for v in senders):
        raise ValueError("%s: only venues %04x keep to the arrival rule" % (case.name, conforming))
    print("gen: venue 1 sends every %d cycles with SHARE %d and CREDIT_MAX 1" % (period, share[HELD_LEAF_VENUE]))
    print("gen: venues %04x keep to the arrival rule, most entries waiting in stamp order %s"
          % (conforming, " ".join("%d:%d" % (v, depth[v]) for v in senders)))

    last = ISOLATION_START + 1000 * len(plan)
    case.read_counters(last)
    case.checks.append("CONFORMING %04x" % conforming)
    case.checks.append("EVERY %04x" % conforming)
    case.checks.append("NODROP")
    case.checks.append("FINAL")


@case(BOTH, "rules")
def held_leaf_order_2(case):
    # Four older venues would keep more than RESERVED_DEPTH of venue 1's entries waiting
    held_leaf_order(case, 2, HELD_PAIR_PLAN)


@case(BOTH, "rules")
def held_leaf_credit_kept(case):
    # Fourteen cycles of older entries from venues 2 and 3 fill the credit tree, so venue 1's leaf is
    # full while it earns. Its entry of start + 20 must still be a credit token and come before venue
    # 4's entry of start + 21.
    held_leaf_order(case, 4, [((2, 3), 14)], older_venues=(2, 3))


@case(BOTH, "rules")
def held_leaf_order_4(case):
    held_leaf_order(case, 4, HELD_PAIR_PLAN + HELD_QUAD_PLAN)


@case(BOTH, "rules")
def held_leaf_order_6(case):
    held_leaf_order(case, 6, HELD_PAIR_PLAN + HELD_QUAD_PLAN)


@case(BOTH, "rules")
def held_leaf_order_8(case):
    held_leaf_order(case, 8, HELD_PAIR_PLAN + HELD_QUAD_PLAN)


# Random venues within the arrival rule behind full leaves, and CREDIT_MAX commits while entries wait

PACED_BUDGET = 144
FILLER_SHARE = 8
PROBE_SHARE = 12
COMMIT_PROBE_SHARE = 16

# Accept cycles around a COMMIT write in which either cap can apply. An entry accepted two cycles
# before the write is charged before the earliest copy, and queued writes can delay the copy.
COMMIT_REACH = (1, 16)


def keeps_credit(cycles, share, caps):
    """True when the balance less 256 for each entry not yet released never falls below zero.

    caps lists (cycle, CREDIT_MAX) from cycle 0. Each arrival is charged 256
    and every cycle earns the share. The window runs from the first arrival to
    the last, because a release is decided on the balance before its own
    cycle's share, which makes this one SHARE stricter than counting both ends.
    """
    events = sorted([(cycle, 0, cap) for cycle, cap in caps[1:]] + [(cycle, 1, None) for cycle in cycles])
    limit = caps[0][1]
    balance = 256 * limit
    now = 0
    for cycle, kind, cap in events:
        balance = min(256 * limit, balance + (cycle - now) * share)
        now = cycle
        if kind == 0:
            limit = cap
            balance = min(balance, 256 * limit)
            continue
        balance -= 256
        if balance < 0:
            return False
    return True


def cap_steps(commits, venue):
    """CREDIT_MAX of a venue from cycle 0, taking the lower cap within COMMIT_REACH of each commit."""
    steps = [(0, gz.Config().credit_max[venue])]
    for cycle, caps in commits:
        if venue in caps:
            before, after = COMMIT_REACH
            steps.append((cycle - before, min(steps[-1][1], caps[venue])))
            steps.append((cycle + after, caps[venue]))
    return steps


def sweep_depth(arrivals, first, last):
    """Most entries each venue holds in stamp order while a sweep takes one slot in eight.

    The sweep runs from cycle first to cycle last, and the worst of its eight phases is taken.
    """
    worst = [0] * gz.NUM_VENUES
    for phase in range(8):
        depth = stamp_order_depth(arrivals, lambda cycle: first <= cycle <= last and cycle % 8 == phase)
        worst = [max(a, b) for a, b in zip(worst, depth)]
    return worst


def claim_conforming(case, arrivals, share, commits, depth, margin=0):
    """Mask of the senders that keep to the arrival rule and never wait past their reserved entries."""
    conforming = 0
    senders = sorted({venue for _, venue in arrivals})
    for venue in senders:
        cycles = [cycle for cycle, v in arrivals if v == venue]
        if keeps_credit(cycles, share[venue], cap_steps(commits, venue)) \
                and depth[venue] <= gz.RESERVED_DEPTH - margin:
            conforming |= 1 << venue
    print("gen: venues %04x keep to the arrival rule, most entries waiting in stamp order %s"
          % (conforming, " ".join("%d:%d" % (v, depth[v]) for v in senders)))
    if conforming != sum(1 << v for v in senders):
        raise ValueError("%s: only venues %04x of %04x keep to the arrival rule"
                         % (case.name, conforming, sum(1 << v for v in senders)))
    return conforming


class Sender:
    """Own-symbol updates of every venue, counted so that each one publishes."""

    def __init__(self, case):
        self.case = case
        self.counts = [0] * gz.NUM_VENUES

    def send(self, cycle, venue):
        own_update(self.case, cycle, venue, self.counts[venue])
        self.counts[venue] += 1


def thin(cycles, share, credit_max):
    """Drop the arrivals that would break the arrival rule, starting from a full balance."""
    kept = []
    for cycle in sorted(set(cycles)):
        if keeps_credit(kept + [cycle], share, [(0, credit_max)]):
            kept.append(cycle)
    return kept


def paced_cycles(rng, start, stop, period, credit_max, share):
    """Arrivals near a period with bursts of up to CREDIT_MAX + 1, thinned to the arrival rule."""
    candidates = []
    cycle = start
    while cycle < stop:
        if rng.random() < 0.15:
            candidates += range(cycle, cycle + rng.randint(2, credit_max + 1))
            cycle += credit_max + 1
        else:
            candidates.append(cycle)
        cycle += max(1, period + rng.choice((-1, -1, 0, 0, 1)))
    return thin(candidates, share, credit_max)


def probe_arrivals(rng, probes, first, stop, share):
    """Younger entries from the probe venues in turn, thinned to each probe's arrival rule."""
    step = rng.randint(2, 5)
    arrivals = []
    for index, venue in enumerate(probes):
        cycles = range(first + step * index, stop, step * len(probes))
        arrivals += [(cycle, venue) for cycle in thin(cycles, share, gz.Config().credit_max[venue])]
    return arrivals


@case(BOTH, "rules")
def credit_held_random(case):
    # Pace three to five venues near their shares with CREDIT_MAX 1 to 3, behind runs of older
    # credit tokens from up to four other venues that fill the tree, with younger probes after them
    rng = case.rng
    order = rng.sample(range(gz.NUM_VENUES), gz.NUM_VENUES)
    paced = order[:rng.randint(3, 5)]
    fillers = order[len(paced):len(paced) + 4]
    probes = order[len(paced) + 4:len(paced) + 8]
    share = {v: 0 for v in range(gz.NUM_VENUES)}
    credit_max = {}
    for venue in fillers:
        share[venue], credit_max[venue] = FILLER_SHARE, 16
    for venue in probes:
        share[venue] = PROBE_SHARE

    # Draw send periods until their shares fit beside the others
    while True:
        period = {venue: rng.randint(2, 12) for venue in paced}
        for venue in paced:
            share[venue] = -(-256 // period[venue]) + rng.randint(0, 3)
        if sum(share[venue] for venue in paced) <= PACED_BUDGET:
            break
    for venue in paced:
        credit_max[venue] = rng.randint(1, 3)
        print("gen: venue %d sends about every %d cycles with SHARE %d and CREDIT_MAX %d"
              % (venue, period[venue], share[venue], credit_max[venue]))
    commit = case.configure(0, share=share, credit_max=credit_max) - 1
    sender = Sender(case)

    # Start after the commit's sweep, so that every cycle is a live slot
    episodes = 12
    for episode in range(episodes):
        start = ISOLATION_START + 1000 * episode + 20
        active = rng.sample(fillers, rng.randint(1, 4))
        older = rng.randint(0, 16)
        stop = start + rng.randint(32, 128)
        streams = {venue: paced_cycles(rng, start + rng.randrange(period[venue]), stop, period[venue],
                                       credit_max[venue], share[venue]) for venue in paced}
        probe_entries = probe_arrivals(rng, probes, start + rng.randint(4, 24), stop + 24, PROBE_SHARE)

        # Shorten the older runs until no venue waits past its reserved entries
        while True:
            arrivals = [(start - older + k, venue) for venue in active for k in range(older)]
            arrivals += [(cycle, venue) for venue in paced for cycle in streams[venue]]
            arrivals += probe_entries
            if older == 0 or max(stamp_order_depth(arrivals)) <= gz.RESERVED_DEPTH:
                break
            older -= 1
        for cycle, venue in arrivals:
            sender.send(cycle, venue)
        print("gen: episode %d from cycle %d, %d older entries from each of venues %s, %d paced entries"
              % (episode, start, older, " ".join(map(str, sorted(active))),
                 sum(len(cycles) for cycles in streams.values())))

    # Claim every venue that keeps to the arrival rule and never waits past its reserved entries
    arrivals = [(e.cycle, e.args[0]) for e in case.events if e.kind == "BEAT"]
    conforming = claim_conforming(case, arrivals, share, [(commit, credit_max)], stamp_order_depth(arrivals))
    work_checks(case, max(cycle for cycle, _ in arrivals), conforming)
    case.checks.append("CONFORMING %04x" % conforming)
    case.checks.append("EXACT")


@case(BOTH, "rules")
def credit_max_commit(case):
    # Lower the CREDIT_MAX of one venue and raise another's in one commit while their entries wait
    # behind older credit tokens, and swap them at the next commit. Every commit restarts the sweep,
    # so every episode runs beside sweep slots.
    rng = case.rng
    order = rng.sample(range(gz.NUM_VENUES), gz.NUM_VENUES)
    pair = order[:2]
    fillers = order[2:5]
    second_fillers = order[5:8]
    probes = order[8:12]
    share = {v: 0 for v in range(gz.NUM_VENUES)}
    for venue in fillers + second_fillers:
        share[venue] = FILLER_SHARE
    for venue in probes:
        share[venue] = COMMIT_PROBE_SHARE
    for venue in pair:
        share[venue] = rng.choice((16, 24, 32, 48))
    high, low = rng.randint(10, 14), rng.randint(1, 2)
    caps = {pair[0]: high, pair[1]: low}
    caps.update({venue: 16 for venue in fillers + second_fillers})
    commits = [(case.configure(0, share=share, credit_max=caps) - 1, dict(caps))]
    print("gen: venues %d and %d with SHARE %d and %d swap CREDIT_MAX %d and %d at every commit"
          % (pair[0], pair[1], share[pair[0]], share[pair[1]], high, low))
    sender = Sender(case)

    episodes = 8
    start = 2000
    for episode in range(episodes):
        lowered, raised = (pair[0], pair[1]) if episode % 2 == 0 else (pair[1], pair[0])
        second_active = rng.sample(second_fillers, rng.randint(2, 3))
        older = rng.randint(10, 14)
        arrivals = [(start - older + k, venue) for venue in fillers for k in range(older)]

        # Send most or all of the high cap from the venue about to be lowered, then commit while it
        # waits. Its last entry is accepted two cycles before the write, so that every entry is
        # releasable and keeps its credit under the lowered cap. Its leaf FIFO and the node FIFOs on
        # its path hold about ten tokens, so the rest stay releasable behind the older entries.
        burst = rng.randint(high - 2, high)
        arrivals += [(start + k, lowered) for k in range(burst)]
        commit = start + burst + 1 + rng.randint(0, 10)
        case.configure(commit - 2, credit_max={lowered: low, raised: high})
        commits.append((commit, {lowered: low, raised: high}))

        # Let the raised venue fill its new cap, then send all of it behind a second run of older
        # entries and go on at its share, so that its waiting entries need what it earns meanwhile
        refill = commit + COMMIT_REACH[1] + -(-256 * high // share[raised])
        second = rng.randint(8, 14)
        arrivals += [(refill - second + k, venue) for venue in second_active for k in range(second)]
        period = -(-256 // share[raised])
        follow = list(range(refill + high, refill + high + 32, period))[:gz.RESERVED_DEPTH - 2 - high]
        paced = list(range(refill, refill + high)) + follow
        arrivals += [(cycle, raised) for cycle in thin(paced, share[raised], high)]

        # Offer younger entries from the probes while both venues wait
        arrivals += probe_arrivals(rng, probes, start + rng.randint(1, 6), refill + high + 24, COMMIT_PROBE_SHARE)
        for cycle, venue in sorted(arrivals):
            sender.send(cycle, venue)
        print("gen: episode %d from cycle %d, venue %d sends %d of CREDIT_MAX %d, commit at cycle %d lowers it to %d "
              "and raises venue %d to %d, which sends it all at cycle %d"
              % (episode, start, lowered, burst, high, commit, low, raised, high, refill))
        start += 1500

    # Claim every venue that keeps to the arrival rule, with a slot of margin for a sweep restart.
    # Entries in flight at a commit take the new epoch, so the order is checked by the rules alone.
    arrivals = [(e.cycle, e.args[0]) for e in case.events if e.kind == "BEAT"]
    last = max(cycle for cycle, _ in arrivals)
    conforming = claim_conforming(case, arrivals, share, commits, sweep_depth(arrivals, 0, last), margin=1)
    case.read_counters(last + 1_000)
    case.checks.append("CONFORMING %04x" % conforming)
    case.checks.append("EVERY %04x" % conforming)
    case.checks.append("NODROP")
    case.checks.append("FINAL")
    report_load(case)


# Work conservation

def own_update(case, cycle, venue, count):
    """The venue's count-th update on its own 256 symbols, each with a new bid price, so that it publishes."""
    case.update(cycle, venue, 256 * venue + count % 256, 10_000 + count, 1 + count % 1000, 20_000 + count,
                1 + count % 1000)


def ideal_rate(cycles):
    """Updates per cycle of a block that applies one waiting update in every cycle."""
    cycles = sorted(cycles)
    if not cycles:
        return 0.0
    done = cycles[0] - 1
    for cycle in cycles:
        done = max(cycle, done + 1)
    return len(cycles) / (done - cycles[0] + 1)


def report_load(case):
    cycles = [e.cycle for e in case.events if e.kind == "BEAT"]
    offered = len(cycles) / (max(cycles) - min(cycles) + 1)
    print("gen: %d updates, offered %.4f per cycle, %.4f per cycle with one applied whenever one waits"
          % (len(cycles), offered, ideal_rate(cycles)))


def work_checks(case, last, venues=0xFFFF, no_drop=True):
    case.read_counters(last + 1_000)
    case.checks.append("EVERY %04x" % venues)
    if no_drop:
        case.checks.append("NODROP")
    case.checks.append("FINAL")
    report_load(case)


@case(BOTH, "rules")
def work_one_venue(case):
    # Send a burst far past the credit cap from one venue
    for k in range(25):
        own_update(case, 20 + k, 4, k)
    work_checks(case, 44, 1 << 4)
    case.checks.append("EXACT")


@case(BOTH, "rules")
def work_one_venue_lengths(case):
    # Space the bursts so that each venue starts with a full credit cap
    start = 20
    for index, length in enumerate(range(25, 41)):
        venue = index % gz.NUM_VENUES
        for k in range(length):
            own_update(case, start + k, venue, k)
        start += length + 400
    work_checks(case, start)
    case.checks.append("EXACT")


@case(BOTH, "rules")
def work_eight_bursts(case):
    # Send 10 updates every 100 cycles from each of venues 0 to 7, at random phases
    rng = case.rng
    last = 0
    for venue in range(8):
        phase = rng.randrange(100)
        count = 0
        for burst in range(100):
            for k in range(10):
                cycle = 20 + phase + 100 * burst + k
                own_update(case, cycle, venue, count)
                count += 1
                last = max(last, cycle)
    work_checks(case, last, 0x00FF)


def random_arrivals(case, rate, stop=8_020):
    rng = case.rng
    counts = [0] * gz.NUM_VENUES
    last = 0
    for cycle in range(20, stop):
        for venue in range(gz.NUM_VENUES):
            if rng.random() < rate / gz.NUM_VENUES:
                own_update(case, cycle, venue, counts[venue])
                counts[venue] += 1
                last = cycle
    return last


@case(BOTH, "rules")
def work_random_0_9(case):
    last = random_arrivals(case, 0.909)
    work_checks(case, last)


@case(BOTH, "rules")
def work_random_1_09(case):
    # Offer more than one update per cycle, so that the pools fill and venues drop
    last = random_arrivals(case, 1.094)
    work_checks(case, last, no_drop=False)


SWITCH_MODES = ("silent", "credit", "bursts", "flood")
SWITCH_WEIGHTS = (35, 45, 10, 10)


@case(BOTH, "rules")
def isolation_switching(case):
    # Switch each venue at random between silence, traffic within its credit,
    # bursts of three cycles in thirteen and a flood
    rng = case.rng
    start, stop = 100, 20_100
    share, cap = 14 / 256, 8
    modes = rng.choices(SWITCH_MODES, SWITCH_WEIGHTS, k=gz.NUM_VENUES)
    balance = [cap] * gz.NUM_VENUES
    counts = [0] * gz.NUM_VENUES
    phase = [0] * gz.NUM_VENUES
    for cycle in range(start, stop):
        for venue in range(gz.NUM_VENUES):
            balance[venue] = min(cap, balance[venue] + share)
            if rng.random() < 0.001:
                modes[venue] = rng.choices(SWITCH_MODES, SWITCH_WEIGHTS)[0]
                phase[venue] = cycle
            mode = modes[venue]
            if mode == "credit":
                send = balance[venue] >= 1.5 and rng.random() < 0.9 * share
            elif mode == "bursts":
                send = (cycle - phase[venue]) % 13 < 3
            else:
                send = mode == "flood"
            if not send:
                continue
            own_update(case, cycle, venue, counts[venue])
            counts[venue] += 1
            if balance[venue] >= 1:
                balance[venue] -= 1
    work_checks(case, stop, no_drop=False)


@case(BOTH, "rules")
def isolation_shared_held(case):
    # Load a fifth of the venues heavily and the rest lightly on a few shared
    # symbols, with egress held in long phases
    rng = case.rng
    start, stop = 100, 20_100
    heavy = rng.sample(range(gz.NUM_VENUES), gz.NUM_VENUES // 5)
    symbols = rng.randint(1, 40)
    for cycle in range(start, stop):
        for venue in range(gz.NUM_VENUES):
            if rng.random() < (0.5 if venue in heavy else 0.05):
                case.random_quote(cycle, venue, rng.randrange(symbols), spread=6)
    cycle = start
    while cycle < stop:
        cycle += rng.randrange(200, 3_000)
        held = rng.randrange(1, 2_501)
        case.ready(cycle, 0)
        case.ready(cycle + held, 1)
        cycle += held
    case.read_counters(max(stop, cycle) + 1_000)
    case.checks.append("FINAL")
    report_load(case)
    print("gen: venues %s at 0.5 per cycle on %d symbols" % (" ".join(map(str, sorted(heavy))), symbols))


# Output

def standard_regs(model):
    regs = []
    for address in (gz.REG_ID, gz.REG_BUILD, gz.REG_EPOCH, gz.REG_HALT, gz.REG_STALE,
                    gz.REG_GAP, gz.REG_COMMIT_ERROR, gz.REG_RESYNC, gz.REG_OUT_SEQ_LO,
                    gz.REG_OUT_SEQ_HI):
        regs.append((address, model.read(address)[0], 0xFFFFFFFF))
    status = model.read(gz.REG_STATUS)[0]
    regs.append((gz.REG_STATUS, status, ~gz.STATUS_SWEEP_ACTIVE & 0xFFFFFFFF))
    for venue in range(gz.NUM_VENUES):
        base = gz.COUNTER_BASE + gz.COUNTER_STRIDE * venue
        for offset in (gz.CNT_ACCEPTED, gz.CNT_REJECTED, gz.CNT_DROPPED):
            regs.append((base + offset, model.read(base + offset)[0], 0xFFFFFFFF))
            regs.append((base + offset + 4, model.read(base + offset + 4)[0], 0xFFFFFFFF))
        if model.depth_known[venue]:
            regs.append((base + gz.CNT_MAX_DEPTH, model.read(base + gz.CNT_MAX_DEPTH)[0], 0xFFFFFFFF))
    return regs


def rules_regs(case):
    accepts = [(e.cycle, e.args[0], case.timeline.at(e.cycle), e.args[1])
               for e in case.events if e.kind == "BEAT"]
    resyncs = [(e.cycle + 50, e.args[1]) for e in case.events
               if e.kind == "WRITE" and e.args[0] == gz.REG_RESYNC]
    run = gz.IngressRun(accepts, resyncs, case.num_symbols)
    regs = [(gz.REG_ID, gz.ID_VALUE, 0xFFFFFFFF)]
    for venue in range(gz.NUM_VENUES):
        base = gz.COUNTER_BASE + gz.COUNTER_STRIDE * venue
        regs.append((base + gz.CNT_REJECTED, run.rejected[venue], 0xFFFFFFFF))
        regs.append((base + gz.CNT_REJECTED + 4, 0, 0xFFFFFFFF))
    for address, value in case.regs:
        regs.append((address, value, 0xFFFFFFFF))
        if address % gz.COUNTER_STRIDE in (gz.CNT_ACCEPTED, gz.CNT_REJECTED, gz.CNT_DROPPED):
            regs.append((address + 4, 0, 0xFFFFFFFF))
    return regs


def build_case(name, build, seed, num_symbols):
    builds, mode, function = CASES[name]
    if build not in builds:
        raise SystemExit("case %s has no %s build" % (name, build))
    case = Case(name, build, seed, num_symbols)
    case.seed = seed
    function(case)
    if case.end_cycle is None:
        case.end(case.last_cycle() + 400)
    return case, mode


def stim_text(case):
    lines = ["# %s %s" % (case.name, case.build), "TIME %d %d" % (case.timeline.t0, case.timeline.step)]
    for events, reset in case.segments:
        lines += event_lines(events)
        lines.append("RESET %d %d" % (reset.cycle, reset.args[0]))
    lines += event_lines(case.events)
    lines.append("END %d" % case.end_cycle)
    return "\n".join(lines) + "\n"


def event_lines(events):
    lines = []
    order = {"JUMP": 0, "WRITE": 1, "READ": 2, "READY": 3, "READYRAND": 3, "BEAT": 4}
    for event in sorted(events, key=lambda e: (e.cycle, order[e.kind])):
        if event.kind == "BEAT":
            lines.append("BEAT %d %d %064x" % (event.cycle, event.args[0], event.args[1]))
        elif event.kind == "WRITE":
            address, data, strb, slverr = event.args
            line = "WRITE %d %03x %08x" % (event.cycle, address, data)
            if strb != 0xF:
                line += " %x" % strb
            lines.append(line + (" SLVERR" if slverr else ""))
        elif event.kind == "READ":
            address, expected, mask, slverr = event.args
            lines.append("READ %d %03x %08x %08x%s" % (event.cycle, address, expected, mask,
                                                       " SLVERR" if slverr else ""))
        elif event.kind == "READYRAND":
            lines.append("READYRAND %d %d %d" % (event.cycle, event.args[0], event.args[1]))
        else:
            lines.append("%s %d %s" % (event.kind, event.cycle, " ".join(map(str, event.args))))
    return lines


def expect_text(case, mode, out):
    lines = ["MODE %s" % mode, "CHECK BUILD %s" % case.build]
    if case.num_symbols != gz.NUM_SYMBOLS:
        lines.append("CHECK SYMBOLS %d" % case.num_symbols)
    if mode == "exact":
        if case.segments:
            raise ValueError("%s: a case with a reset needs rules mode" % case.name)
        check_conforming(case, *exact_shares(case))
        model = gz.Block(case.build, case.num_symbols)
        for value in model.run(case.events, case.timeline):
            lines.append("BEAT %s" % gz.beat_hex(case.build, value))
        regs = standard_regs(model)
    else:
        regs = rules_regs(case)
    for address, value, mask in regs:
        lines.append("REG %03x %08x %08x" % (address, value, mask))
    lines += ["CHECK %s" % check for check in case.checks]
    if case.baseline:
        sibling = os.path.basename(os.path.normpath(out)).replace(case.name, case.baseline)
        lines.append("BASELINE ../%s" % sibling)
    return "\n".join(lines) + "\n"


def exact_shares(case):
    share = [14] * gz.NUM_VENUES
    credit_max = [8] * gz.NUM_VENUES
    for event in case.events:
        if event.kind != "WRITE":
            continue
        address, data = event.args[0], event.args[1]
        if gz.SHADOW_BASE + gz.CFG_SHARE <= address < gz.SHADOW_BASE + gz.CFG_SHARE + 64:
            share[(address - gz.SHADOW_BASE - gz.CFG_SHARE) // 4] = data
        if gz.SHADOW_BASE + gz.CFG_CREDIT <= address < gz.SHADOW_BASE + gz.CFG_CREDIT + 64:
            credit_max[(address - gz.SHADOW_BASE - gz.CFG_CREDIT) // 4] = min(data, 16)
    return share, credit_max


def main():
    parser = argparse.ArgumentParser(description="Write stim.txt and expect.txt for one case.")
    parser.add_argument("--case")
    parser.add_argument("--build", choices=BOTH, default="nbbo")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out")
    parser.add_argument("--symbols", type=int, default=gz.NUM_SYMBOLS)
    parser.add_argument("--list", action="store_true", help="print every case, its builds and mode")
    args = parser.parse_args()
    if args.list:
        for name, (builds, mode, _) in CASES.items():
            print("%-28s %-13s %s" % (name, ",".join(builds), mode))
        return 0
    if not args.case or not args.out:
        parser.error("--case and --out are required")
    if args.case not in CASES:
        parser.error("unknown case %s" % args.case)
    os.makedirs(args.out, exist_ok=True)
    print("gen: %s %s seed %d" % (args.case, args.build, args.seed))
    case, mode = build_case(args.case, args.build, args.seed, args.symbols)
    with open(os.path.join(args.out, "stim.txt"), "w") as handle:
        handle.write(stim_text(case))
    expect = expect_text(case, mode, args.out)
    with open(os.path.join(args.out, "expect.txt"), "w") as handle:
        handle.write(expect)
    beats = sum(1 for line in expect.splitlines() if line.startswith("BEAT"))
    events = len(case.events)
    print("gen: wrote %d events and %s to %s" % (
        events, "%d expected beats" % beats if mode == "exact" else "rules mode", args.out))
    return 0


# Soak cases

SOAK_MODES = ("silent", "credit", "bursts", "flood")
SOAK_OWN_SYMBOLS = 48
SOAK_POOL_LIMITS = (0, 4, 16, 32, 64, 128, 300, 512, 1023)


def soak_own_sender(case, base):
    """Send each venue's next update on its own symbols, with new prices, so that every stored one publishes."""
    counts = [0] * gz.NUM_VENUES

    def send(cycle, venue):
        count = counts[venue]
        counts[venue] += 1
        case.update(cycle, venue, SOAK_OWN_SYMBOLS * venue + count % SOAK_OWN_SYMBOLS, base + count,
                    1 + count % 1000, base + 10_000 + count, 1 + count % 1000)
    return send


def soak_shared_sender(case, symbols):
    """Send a random quote on one of the shared symbols, or now and then a clear, a heartbeat, a
    sequence number behind or ahead, a symbol out of range or an update that crosses itself."""
    def send(cycle, venue):
        symbol = case.rng.choice(symbols)
        kind = case.rng.random()
        if kind < 0.08:
            case.clear(cycle, venue, symbol)
        elif kind < 0.10:
            case.heartbeat(cycle, venue)
        elif kind < 0.12:
            case.beat(cycle, venue, gz.encode_record(symbol, case.sequence[venue] - 2, 10_000, 10_010, 10, 10))
        elif kind < 0.14:
            case.sequence[venue] += case.rng.randint(1, 5)
            case.random_quote(cycle, venue, symbol, spread=6)
        elif kind < 0.15:
            case.update(cycle, venue, 0xFFFF0000 + symbol, 10_000, 10, 10_010, 10)
        elif kind < 0.16:
            case.update(cycle, venue, symbol, 10_010, 10, 10_000, 10)
        else:
            case.random_quote(cycle, venue, symbol, spread=6)
    return send


def soak_traffic(case, start, stop, senders, weights, dwell, config_at, steady=(), steady_rate=0.03):
    """Switch each venue at random between silence, traffic within its credit, bursts at one per
    cycle and a flood; steady venues stay within their credit throughout."""
    rng = case.rng
    state = {}
    for venue in senders:
        mode = "credit" if venue in steady else rng.choices(SOAK_MODES, weights)[0]
        state[venue] = [mode, start + rng.randint(*dwell), 4.0, 0, start]
    sent = [0] * gz.NUM_VENUES
    for cycle in range(start, stop):
        share, cap = config_at(cycle)
        for venue, send in senders.items():
            item = state[venue]
            if cycle >= item[1] and venue not in steady:
                item[0] = rng.choices(SOAK_MODES, weights)[0]
                item[1] = cycle + rng.randint(*dwell)
                item[4] = cycle
            mode = item[0]
            item[2] = min(cap[venue], item[2] + share[venue] / 256)
            if mode == "credit":
                rate = steady_rate if venue in steady else 0.9 * share[venue] / 256
                fire = item[2] >= 1.5 and rng.random() < rate
            elif mode == "bursts":
                if item[3] == 0 and cycle >= item[4]:
                    length = rng.randint(2, 24)
                    item[3] = length
                    item[4] = cycle + length + rng.randint(10, 300)
                fire = item[3] > 0
                item[3] = max(0, item[3] - 1)
            else:
                fire = mode == "flood"
            if fire:
                send(cycle, venue)
                sent[venue] += 1
                item[2] = max(0.0, item[2] - 1)
    return sent


def soak_config_at(plan):
    """Look up the shares and caps that the generator assumes in a cycle, from (cycle, share, cap) steps."""
    def config_at(cycle, plan=sorted(plan, key=lambda step: step[0])):
        share, cap = plan[0][1], plan[0][2]
        for start, step_share, step_cap in plan:
            if start > cycle:
                break
            share, cap = step_share, step_cap
        return share, cap
    return config_at


def soak_shares(rng, venues, budget):
    """Split at most budget of share among venues at random, some of them getting none."""
    share = {venue: 0 for venue in venues}
    total = budget if rng.random() < 0.4 else rng.randrange(budget + 1)
    for _ in range(total):
        share[rng.choice(venues)] += 1
    for venue in venues:
        if rng.random() < 0.15:
            share[venue] = 0
    return share


def soak_commit(case, rng, cycle, share, cap, others, budget, plan):
    # Commit new shares and caps for the switching venues, or a refused set
    if rng.random() < 0.2:
        return soak_refused(case, rng, cycle, share, cap)
    new_share = soak_shares(rng, others, budget)
    new_cap = {venue: rng.randint(0, gz.RESERVED_DEPTH) for venue in others}
    cycle = case.configure(cycle, share=new_share, credit_max=new_cap)
    for venue in others:
        share[venue] = new_share[venue]
        cap[venue] = new_cap[venue]
    plan.append((cycle, list(share), list(cap)))
    return cycle


def soak_refused(case, rng, cycle, share, cap):
    """Commit a shadow set whose shares add up to more than 224 or with a cap above the reserved
    depth, check and clear COMMIT_ERROR, and write the active shares and caps back to the shadow set."""
    if rng.random() < 0.5:
        cycle = case.configure(cycle, share={venue: 15 for venue in range(gz.NUM_VENUES)})
        restore = {"share": dict(enumerate(share))}
    else:
        venue = rng.randrange(gz.NUM_VENUES)
        cycle = case.configure(cycle, credit_max={venue: rng.randint(gz.RESERVED_DEPTH + 1, 31)})
        restore = {"credit_max": {venue: cap[venue]}}
    case.read(cycle + 6, gz.REG_COMMIT_ERROR, 1, 1)
    case.write(cycle + 8, gz.REG_COMMIT_ERROR, 1)
    case.read(cycle + 14, gz.REG_COMMIT_ERROR, 0, 1)
    return case.configure(cycle + 15, commit=False, **restore)


def soak_ready_phases(case, rng, start, stop, held=(100, 2_500)):
    """Hold TREADY in phases: high, held low, a fixed on-off pattern and random."""
    cycle = start
    while cycle < stop:
        kind = rng.choice(("high", "held", "pattern", "random"))
        end = min(stop, cycle + (rng.randint(*held) if kind == "held" else rng.randint(200, 3_000)))
        if kind == "high":
            case.ready(cycle, 1)
        elif kind == "held":
            case.ready(cycle, 0)
        elif kind == "pattern":
            high, low = rng.randint(1, 4), rng.randint(1, 8)
            for edge in range(cycle, end, high + low):
                case.ready(edge, 1)
                if edge + high < end:
                    case.ready(edge + high, 0)
        else:
            case.ready_random(cycle, rng.randint(10, 90), rng.randrange(1000))
        cycle = end
    case.ready(stop, 1)


@case(BOTH, "rules")
def soak_sweep_live_commits(case):
    # Give venue 15 the best ask of every symbol, so that taking it out of the mask changes every result.
    # Venues 0 to 7 then update their own symbols with bids above its ask, so every update they store
    # publishes, and venues 8 to 14 quote and clear a few shared symbols.
    rng = case.rng
    populator = 15
    own = list(range(8))
    shared = list(range(8, 15))
    steady = sorted(rng.sample(own, 2))
    symbols = list(range(case.num_symbols - 64, case.num_symbols - 64 + rng.randint(2, 32)))
    for symbol in range(case.num_symbols):
        case.update(20 + symbol, populator, symbol, 20_000, 5, 20_001, 5)
    start = 20 + case.num_symbols + 50

    # Take venue 15 out, then change the shares and caps every few thousand cycles
    others = [venue for venue in range(15) if venue not in steady]
    share = [14] * gz.NUM_VENUES
    cap = [8] * gz.NUM_VENUES
    plan = [(0, list(share), list(cap))]
    cycle = case.configure(start + 100, mask=0x7FFF)
    commit = cycle - 1
    stop = commit + gz.SWEEP_PERIOD * case.num_symbols + 1_000
    cycle += rng.randint(3_000, 9_000)
    while cycle < stop - 6_000:
        cycle = soak_commit(case, rng, cycle, share, cap, others, gz.SHARE_LIMIT - 14 * len(steady), plan)
        cycle += rng.randint(3_000, 9_000)

    # Load every live slot while the sweep runs
    senders = {venue: soak_own_sender(case, 30_000) for venue in own}
    senders.update({venue: soak_shared_sender(case, symbols) for venue in shared})
    sent = soak_traffic(case, start, stop, senders, (30, 47, 15, 8), (300, 4_000), soak_config_at(plan),
                        steady=steady)
    case.read_status_every(commit, stop, 500)
    case.read_counters(stop + 1_500)
    every = sum(1 << venue for venue in own + [populator])
    case.checks.append("SWEEP %d 66000" % commit)
    case.checks.append("EVERY %04x" % every)
    case.checks.append("NODROP %04x" % sum(1 << venue for venue in steady + [populator]))
    for venue in steady:
        case.checks.append("SPAN %d %d %d 0" % (venue, start, stop))
    case.checks.append("FINAL")
    report_load(case)
    print("gen: steady venues %s, %d shared symbols, %d records offered while the sweep ran"
          % (" ".join(map(str, steady)), len(symbols), sum(sent)))


@case(BOTH, "rules")
def soak_held_floods_pool_reset(case):
    # Fill the pool and the spill registers behind a held egress port and reset in the middle of
    # the floods. Then hold egress in phases while venues switch between silence, bursts and floods,
    # eight of them on their own symbols and eight sharing a few symbols, and change the pool limits
    # as they spill.
    rng = case.rng
    own = sorted(rng.sample(range(gz.NUM_VENUES), 8))
    shared = [venue for venue in range(gz.NUM_VENUES) if venue not in own]
    symbols = list(range(case.num_symbols - 64, case.num_symbols - 64 + rng.randint(1, 16)))
    senders = {venue: soak_own_sender(case, 10_000) for venue in own}
    senders.update({venue: soak_shared_sender(case, symbols) for venue in shared})
    fixed = soak_config_at([(0, [14] * gz.NUM_VENUES, [8] * gz.NUM_VENUES)])
    case.configure(0, pool_limit={venue: rng.choice((32, 64, 128)) for venue in range(gz.NUM_VENUES)})
    held = rng.randint(300, 1_500)
    cut = held + rng.randint(1_000, 3_000)
    case.ready_random(100, rng.randint(30, 90), rng.randrange(1000))
    case.ready(held, 0)
    soak_traffic(case, 100, cut, senders, (10, 20, 20, 50), (200, 2_000), fixed)
    case.reset(cut, rng.randint(1, 16))

    # Start again from the reset values and change a few limits every few thousand cycles
    start, stop = 0, 30_000
    limits = {venue: rng.choice(SOAK_POOL_LIMITS) for venue in range(gz.NUM_VENUES)}
    cycle = case.configure(start, pool_limit=limits) + rng.randint(1_000, 4_000)
    while cycle < stop - 1_000:
        changes = {venue: rng.choice(SOAK_POOL_LIMITS) for venue in rng.sample(range(gz.NUM_VENUES),
                                                                              rng.randint(1, 4))}
        cycle = case.configure(cycle, pool_limit=changes) + rng.randint(2_000, 5_000)
    soak_traffic(case, start, stop, senders, (30, 40, 20, rng.choice((4, 8, 15))), (200, 3_000), fixed)
    soak_ready_phases(case, rng, start, stop)
    case.read_counters(stop + 1_500)
    case.checks.append("EVERY %04x" % sum(1 << venue for venue in own))
    case.checks.append("FINAL")
    report_load(case)
    print("gen: reset at cycle %d after %d held cycles, own venues %s, %d shared symbols"
          % (cut, cut - held, " ".join(map(str, own)), len(symbols)))


@case(BOTH, "rules")
def soak_commits_halts_switching(case):
    # Commit new shares, caps, pool limits, tie rules and masks, refuse some commits and halt
    # venues every few thousand cycles, with short egress holds, while venues switch modes.
    # Masks and halts take out only venues on the shared symbols, so that every update stored by
    # a venue on its own symbols still publishes.
    rng = case.rng
    own = sorted(rng.sample(range(gz.NUM_VENUES), 8))
    shared = [venue for venue in range(gz.NUM_VENUES) if venue not in own]
    symbols = list(range(case.num_symbols - 64, case.num_symbols - 64 + rng.randint(2, 24)))
    start, stop = 200, 40_000
    share = [14] * gz.NUM_VENUES
    cap = [8] * gz.NUM_VENUES
    plan = [(0, list(share), list(cap))]
    cycle = 300
    ready_until = 0
    while cycle < stop - 1_500:
        action = rng.choice(("shares", "shares", "refused", "halt", "mask", "tie", "pool", "hold", "pattern"))
        if action == "shares":
            new_share = soak_shares(rng, list(range(gz.NUM_VENUES)), gz.SHARE_LIMIT)
            new_cap = {venue: rng.randint(0, gz.RESERVED_DEPTH) for venue in range(gz.NUM_VENUES)}
            cycle = case.configure(cycle, share=new_share, credit_max=new_cap)
            share = [new_share[venue] for venue in range(gz.NUM_VENUES)]
            cap = [new_cap[venue] for venue in range(gz.NUM_VENUES)]
            plan.append((cycle, list(share), list(cap)))
        elif action == "refused":
            cycle = soak_refused(case, rng, cycle, share, cap)
        elif action == "halt":
            halted = sum(1 << venue for venue in shared if rng.random() < 0.3)
            case.write(cycle, gz.REG_HALT, halted)
            cycle += 1
        elif action == "mask":
            removed = sum(1 << venue for venue in shared if rng.random() < 0.3)
            cycle = case.configure(cycle, mask=0xFFFF & ~removed)
        elif action == "tie":
            rank = list(range(gz.NUM_VENUES))
            rng.shuffle(rank)
            cycle = case.configure(cycle, tie_rule=rng.randrange(2), rank=dict(enumerate(rank)))
        elif action == "pool":
            changes = {venue: rng.choice(SOAK_POOL_LIMITS) for venue in rng.sample(range(gz.NUM_VENUES), 3)}
            cycle = case.configure(cycle, pool_limit=changes)
        elif cycle >= ready_until:
            length = rng.randint(50, 600) if action == "hold" else rng.randint(200, 800)
            if action == "hold":
                case.ready(cycle, 0)
            else:
                high, low = rng.randint(1, 3), rng.randint(1, 5)
                for edge in range(cycle, cycle + length, high + low):
                    case.ready(edge, 1)
                    case.ready(edge + high, 0)
            case.ready(cycle + length + 8, 1)
            ready_until = cycle + length + 20
        cycle += rng.randint(800, 2_500)

    # Move the time input forward twice on top of its steady rise
    for _ in range(2):
        case.jump(rng.randrange(start, stop), rng.randint(1_000, 1_000_000))

    senders = {venue: soak_own_sender(case, 10_000) for venue in own}
    senders.update({venue: soak_shared_sender(case, symbols) for venue in shared})
    soak_traffic(case, start, stop, senders, (35, 45, 12, 6), (300, 3_000), soak_config_at(plan))
    case.read_status_every(start, stop + 1_000, 250)
    case.read_counters(stop + 1_500)
    case.checks.append("EVERY %04x" % sum(1 << venue for venue in own))
    case.checks.append("FINAL")
    report_load(case)
    print("gen: own venues %s, %d shared symbols" % (" ".join(map(str, own)), len(symbols)))


@case(BOTH, "rules")
def soak_own_symbols_token_wait(case):
    # Keep three venues within a fixed share while the others switch modes under changing shares and
    # caps, short egress holds and forward time jumps. Every venue updates its own symbols, so that
    # every grant shows as a beat and the wait of each conforming token can be counted at the ports.
    rng = case.rng
    steady = sorted(rng.sample(range(gz.NUM_VENUES), 3))
    others = [venue for venue in range(gz.NUM_VENUES) if venue not in steady]
    start, stop = 200, 12_000
    share = [14] * gz.NUM_VENUES
    cap = [8] * gz.NUM_VENUES
    for venue in steady:
        share[venue] = 24
    plan = [(0, list(share), list(cap))]
    cycle = case.configure(0, share=dict(enumerate(share)))
    plan.append((cycle, list(share), list(cap)))
    cycle += rng.randint(500, 2_000)
    while cycle < stop - 1_000:
        cycle = soak_commit(case, rng, cycle, share, cap, others, gz.SHARE_LIMIT - 24 * len(steady), plan)
        if rng.random() < 0.5:
            held = rng.randint(20, 400)
            case.ready(cycle + 50, 0)
            case.ready(cycle + 50 + held, 1)
        cycle += rng.randint(1_000, 2_500)
    for _ in range(3):
        case.jump(rng.randrange(start, stop), rng.randint(1_000, 100_000))

    senders = {venue: soak_own_sender(case, 10_000) for venue in range(gz.NUM_VENUES)}
    soak_traffic(case, start, stop, senders, (35, 45, 15, 5), (100, 1_000), soak_config_at(plan),
                 steady=steady, steady_rate=0.05)
    for venue in steady:
        case.checks.append("SPAN %d %d %d 0" % (venue, start, stop))
    # Leave drops to EVERY and the counters. A steady venue queues past its reserved entries while
    # egress is held, and its spill register can then wait for the pool write slot when its next
    # record arrives, which drops that record.
    case.read_counters(stop + 1_000)
    case.checks.append("EVERY ffff")
    case.checks.append("TOKENWAIT")
    case.checks.append("FINAL")
    report_load(case)
    print("gen: steady venues %s" % " ".join(map(str, steady)))


@case(BOTH, "rules")
def soak_reserved_edge_bursts(case):
    # Send bursts at one per cycle of 12 to 20 records from every venue, around the reserved depth,
    # with small pool limits that change while venues spill, random TREADY and frequent small time
    # jumps, so that venues keep crossing between their reserved entries and the overflow path
    rng = case.rng
    start, stop = 200, 20_000
    limits = {venue: rng.choice((0, 1, 2, 4, 8, 16)) for venue in range(gz.NUM_VENUES)}
    cycle = case.configure(0, pool_limit=limits) + rng.randint(500, 1_500)
    while cycle < stop - 1_000:
        changes = {venue: rng.choice((0, 1, 2, 4, 8, 16, 64)) for venue in rng.sample(range(gz.NUM_VENUES), 4)}
        cycle = case.configure(cycle, pool_limit=changes) + rng.randint(500, 1_500)
    cycle = start
    while cycle < stop:
        case.ready_random(cycle, rng.choice((40, 60, 80, 95, 100)), rng.randrange(1000))
        cycle += rng.randint(300, 1_500)
    case.ready(stop, 1)
    for cycle in range(start, stop, 97):
        case.jump(cycle + rng.randrange(97), rng.randint(1, 9))

    send = soak_own_sender(case, 10_000)
    for venue in range(gz.NUM_VENUES):
        cycle = start + rng.randrange(200)
        while cycle < stop:
            length = rng.randint(12, 20)
            for k in range(length):
                send(cycle + k, venue)
            cycle += length + rng.randint(20, 400)
    case.read_counters(stop + 1_500)
    case.checks.append("EVERY ffff")
    case.checks.append("FINAL")
    report_load(case)


@case(BOTH, "rules")
def work_tie_burst_lone_head(case):
    # Venues 6 and 7 arrive in one cycle and venue 7 sends two more, then venue 12 arrives alone and
    # venue 3 after it. Every venue is within its credit, egress is never held and the time input
    # rises in every cycle, so venue 12's entry must be granted 8 cycles after its acceptance.
    for cycle, venue in ((20, 6), (20, 7), (21, 7), (22, 7), (24, 12), (27, 3)):
        own_update(case, cycle, venue, cycle)
    work_checks(case, 27)
    case.checks.append("CONFORMING ffff")
    case.checks.append("EXACT")


# Credit floors beside a lone on-time credit token

FLOOR_START = ISOLATION_START + 20


def credit_floor(case, credit_max, plan, outside):
    """Send plan's (offset, venue) updates from FLOOR_START under the CREDIT_MAX values of credit_max.

    The venues named in outside must break the arrival rule, and every other
    sender must keep to it. Returns the arrival list.
    """
    commit = case.configure(0, credit_max=credit_max) - 1

    # Raise the time input by one a cycle
    case.timeline.step = 1

    # Start after the commit's sweep, so that every cycle is a live slot
    sender = Sender(case)
    arrivals = sorted((FLOOR_START + offset, venue) for offset, venue in plan)
    for cycle, venue in arrivals:
        sender.send(cycle, venue)
    for venue in sorted({v for _, v in arrivals}):
        offsets = [cycle - FLOOR_START for cycle, v in arrivals if v == venue]
        print("gen: venue %d, CREDIT_MAX %d, updates at b + %s" % (venue, credit_max.get(venue, 8),
                                                                   " ".join(map(str, offsets))))

    # Claim the senders within their credit, and confirm that they are exactly the expected ones
    depth = stamp_order_depth(arrivals)
    conforming = 0
    senders = sorted({venue for _, venue in arrivals})
    for venue in senders:
        cycles = [cycle for cycle, v in arrivals if v == venue]
        caps = cap_steps([(commit, credit_max)], venue)
        if keeps_credit(cycles, 14, caps) and depth[venue] <= gz.RESERVED_DEPTH:
            conforming |= 1 << venue
    expected = sum(1 << venue for venue in senders if venue not in outside)
    if conforming != expected:
        raise ValueError("%s: venues %04x keep to the arrival rule, expected %04x" % (case.name, conforming, expected))
    print("gen: b is cycle %d, venues %04x keep to the arrival rule" % (FLOOR_START, conforming))
    work_checks(case, arrivals[-1][0])
    case.checks.append("CONFORMING %04x" % conforming)
    return arrivals


@case(BOTH, "rules")
def work_stale_credit_floor(case):
    # Venues 1 to 9 arrive in cycle b and venue 8 sends eight more, the last past its credit. Venue 0,
    # with CREDIT_MAX 1, sends a credit token at b + 9 and a spare one at b + 10, and venue 12 sends
    # one at b + 19. Every older credit token is granted by b + 23, so venue 0's entry of b + 9 must
    # be granted in slot b + 24 while venue 8's next entry goes to the spare tree.
    plan = [(0, venue) for venue in range(1, 10)]
    plan += [(offset, 8) for offset in range(1, 9)]
    plan += [(9, 0), (10, 0), (19, 12)]
    credit_floor(case, {0: 1}, plan, outside=(0, 8))


@case(BOTH, "rules")
def work_stale_credit_floor_left(case):
    # The same with the floor on the root's left side. Eight venues arrive in cycle b, a cycle before
    # venue 3, so that its tokens back up behind them; on the right they would lose the tie to it.
    # Venue 2 arrives in b + 1 and venue 3 sends nine from b + 1, the last past its credit. Venue 12,
    # with CREDIT_MAX 1, sends a credit token at b + 10 and a spare one at b + 11, and venue 4's entry
    # of b + 20 keeps the left side pending. Venue 3's last credit token is granted in slot b + 24, so
    # venue 12's entry of b + 10 must be granted in slot b + 25.
    plan = [(0, venue) for venue in (5, 8, 9, 10, 11, 13, 14, 15)]
    plan += [(1, 2)] + [(offset, 3) for offset in range(1, 10)]
    plan += [(10, 12), (11, 12), (20, 4)]
    credit_floor(case, {12: 1}, plan, outside=(3, 12))


# Each side is (bursting venue, lone venue, pending venue, older venues). The older venues are the
# bursting venue's neighbour and seven venues of the other half.
GAP_SIDES = ((8, 0, 12, (1, 2, 3, 4, 5, 6, 7, 9)), (3, 12, 6, (2, 8, 9, 10, 11, 13, 14, 15)))
GAP_SPACING = 300


@case(BOTH, "rules")
def work_credit_gap_burst(case):
    # In each episode the older venues arrive at e - 11 and e - 10 and the bursting venue sends nine
    # updates from e - 9, then one at e and one at e + 6, all within its CREDIT_MAX of 16. Its tokens
    # back up behind the older ones, so that its leaf still holds the entry of e when the entry of
    # e + 6 becomes releasable. The lone venue's entry of e + 1 to e + 5, on the other side of the
    # root, must be granted in the slot after the entry of e, ahead of e + 6. The pending venue sends
    # at e + 16 to e + 18, so that its token climbs the bursting venue's side at that slot.
    plan = []
    episode = 0
    for burst, lone, pending, older in GAP_SIDES:
        for offset in range(1, 6):
            for late in (16, 17, 18):
                start = GAP_SPACING * episode
                plan += [(start + k, venue) for venue in older for k in (-11, -10)]
                plan += [(start + k, burst) for k in range(-9, 1)] + [(start + 6, burst)]
                plan += [(start + offset, lone), (start + late, pending)]
                print("gen: episode %d at b + %d, venue %d bursts, venue %d arrives at e + %d and venue %d at e + %d"
                      % (episode, start, burst, lone, offset, pending, late))
                episode += 1
    credit_floor(case, {8: 16, 3: 16}, plan, outside=())
    case.checks.append("EXACT")


# The time input standing still

# First cycle b and length of each hold, long form first
STILL_HOLDS = ((20, 199), (600, 5))
STILL_VENUES = (14, 4)


def hold_time(case, holds, last):
    """Raise the time input by one in every cycle up to last, except in the holds."""
    held = {start + k for start, length in holds for k in range(length)}
    case.timeline.step = 0
    for cycle in range(1, last + 1):
        if cycle not in held:
            case.jump(cycle, 1)

    # Confirm that the time line stands still in the holds only
    for cycle in range(1, last + 1):
        rise = case.timeline.at(cycle) - case.timeline.at(cycle - 1)
        if rise != (cycle not in held):
            raise ValueError("%s: time input rises by %d in cycle %d" % (case.name, rise, cycle))
    for start, length in holds:
        if case.timeline.at(start + length - 1) != case.timeline.at(start - 1):
            raise ValueError("%s: time input moves in the hold from cycle %d" % (case.name, start))


@case(BOTH, "rules")
def work_time_still(case):
    # The time input keeps its value of cycle b - 1 from b = 20 to b + 198. Venue 14 sends one update
    # in each of b + 1 to b + 4 and venue 4 one in b + 5, so that all five carry the same stamp. The
    # same traffic follows at b = 600 with the time input still from b to b + 4 only. Elsewhere the
    # time input rises by one a cycle up to the counter reads, 1,000 cycles after the last update, and
    # it stands still from then on while the block drains, with no update left waiting. Equal keys go
    # to the lower venue, so the grant order and idle slots are free here, but each update must
    # publish once, in its venue's order, with the right result.
    sender = Sender(case)
    for start, _ in STILL_HOLDS:
        for offset in range(1, 5):
            sender.send(start + offset, 14)
        sender.send(start + 5, 4)

    # Confirm that both venues keep within their credit
    for venue in STILL_VENUES:
        cycles = sorted(e.cycle for e in case.events if e.kind == "BEAT" and e.args[0] == venue)
        if not keeps_credit(cycles, 14, cap_steps([], venue)):
            raise ValueError("%s: venue %d goes past its credit" % (case.name, venue))

    last = STILL_HOLDS[-1][0] + 5
    work_checks(case, last, sum(1 << venue for venue in STILL_VENUES))
    hold_time(case, STILL_HOLDS, case.last_cycle())
    for start, length in STILL_HOLDS:
        print("gen: time input still from cycle %d to %d" % (start, start + length - 1))


if __name__ == "__main__":
    sys.exit(main())
