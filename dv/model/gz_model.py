# gebze-nbbo reference model

from collections import namedtuple

NUM_VENUES = 16
NUM_SYMBOLS = 8192
RESERVED_DEPTH = 16
POOL_DEPTH = 512
EGRESS_DEPTH = 64
SHARE_LIMIT = 224
SWEEP_PERIOD = 8
LATENCY_TARGET = {"nbbo": 24, "montage": 36}
BEAT_BITS = {"nbbo": 256, "montage": 1024}
LEVELS = 5

# Register map
ID_VALUE = 0x475A0100
REG_ID = 0x000
REG_BUILD = 0x004
REG_COMMIT = 0x008
REG_STATUS = 0x00C
REG_EPOCH = 0x010
REG_HALT = 0x014
REG_STALE = 0x018
REG_GAP = 0x01C
REG_COMMIT_ERROR = 0x020
REG_RESYNC = 0x024
REG_OUT_SEQ_LO = 0x028
REG_OUT_SEQ_HI = 0x02C
REG_COUNTER_CLEAR = 0x030
SHADOW_BASE = 0x400
ACTIVE_BASE = 0x600
COUNTER_BASE = 0x800
COUNTER_STRIDE = 32

CFG_MASK = 0x000
CFG_TIE = 0x004
CFG_STALE = 0x008
CFG_RANK = 0x040
CFG_SHARE = 0x080
CFG_CREDIT = 0x0C0
CFG_POOL = 0x100

CNT_ACCEPTED = 0x00
CNT_REJECTED = 0x08
CNT_DROPPED = 0x10
CNT_MAX_DEPTH = 0x18

STATUS_INIT_DONE = 1 << 0
STATUS_COMMIT_PENDING = 1 << 1
STATUS_SWEEP_ACTIVE = 1 << 2
STATUS_COMMIT_ERROR = 1 << 3

OKAY = 0
SLVERR = 2

FLAG_BID_VALID = 1 << 0
FLAG_ASK_VALID = 1 << 1
FLAG_LOCKED = 1 << 2
FLAG_CROSSED = 1 << 3
FLAG_LIVE = 1 << 4
FLAG_SWEEP = 1 << 5
FLAG_GAP = 1 << 6

TIE_SIZE_TIME_RANK = 0
TIE_TIME_RANK = 1


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def put(value, low, width):
    assert 0 <= value < (1 << width), (value, width)
    return value << low


# Venue record

Record = namedtuple(
    "Record",
    "symbol sequence bid_price ask_price bid_size ask_size clear heartbeat")


def encode_record(symbol, sequence, bid_price=0, ask_price=0, bid_size=0,
                  ask_size=0, clear=False, heartbeat=False, reserved=0):
    value = (put(symbol, 0, 32) | put(sequence, 32, 64)
             | put(bid_price, 96, 32) | put(ask_price, 128, 32)
             | put(bid_size, 160, 24) | put(ask_size, 192, 24)
             | put(int(clear), 224, 1) | put(int(heartbeat), 225, 1))
    return value | (reserved & RESERVED_RECORD_BITS)


RESERVED_RECORD_BITS = ((0xFF << 184) | (0xFF << 216)
                        | (((1 << 30) - 1) << 226))


def decode_record(value):
    return Record(field(value, 0, 32), field(value, 32, 64),
                  field(value, 96, 32), field(value, 128, 32),
                  field(value, 160, 24), field(value, 192, 24),
                  bool(field(value, 224, 1)), bool(field(value, 225, 1)))


# Configuration set

class Config:
    def __init__(self):
        self.mask = 0xFFFF
        self.tie_rule = TIE_SIZE_TIME_RANK
        self.stale_timeout = 0
        self.rank = list(range(NUM_VENUES))
        self.share = [14] * NUM_VENUES
        self.credit_max = [8] * NUM_VENUES
        self.pool_limit = [32] * NUM_VENUES

    def copy(self):
        other = Config()
        other.mask = self.mask
        other.tie_rule = self.tie_rule
        other.stale_timeout = self.stale_timeout
        other.rank = list(self.rank)
        other.share = list(self.share)
        other.credit_max = list(self.credit_max)
        other.pool_limit = list(self.pool_limit)
        return other

    def acceptable(self):
        return (sum(self.share) <= SHARE_LIMIT
                and max(self.credit_max) <= RESERVED_DEPTH)

    def locate(self, offset):
        """Return (name, venue, width) of a set offset, or None if unmapped."""
        if offset == CFG_MASK:
            return ("mask", None, 16)
        if offset == CFG_TIE:
            return ("tie_rule", None, 1)
        if offset == CFG_STALE:
            return ("stale_timeout", None, 32)
        for base, name, width in ((CFG_RANK, "rank", 4),
                                  (CFG_SHARE, "share", 9),
                                  (CFG_CREDIT, "credit_max", 5),
                                  (CFG_POOL, "pool_limit", 10)):
            if base <= offset < base + 4 * NUM_VENUES:
                return (name, (offset - base) // 4, width)
        return None

    def read(self, offset):
        name, venue, _ = self.locate(offset)
        value = getattr(self, name)
        return value[venue] if venue is not None else value

    def write(self, offset, data, strb=0xF):
        name, venue, width = self.locate(offset)
        old = self.read(offset)
        merged = apply_strobe(old, data, strb) & ((1 << width) - 1)
        if venue is None:
            setattr(self, name, merged)
        else:
            getattr(self, name)[venue] = merged


def strobe_mask(strb):
    mask = 0
    for byte in range(4):
        if strb >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return mask


def apply_strobe(old, data, strb):
    mask = strobe_mask(strb)
    return (old & ~mask & 0xFFFFFFFF) | (data & mask)


# Selection

Quote = namedtuple("Quote", "bid_price bid_size ask_price ask_size time")

NbboResult = namedtuple(
    "NbboResult",
    "bid_valid bid_price bid_size bid_venue ask_valid ask_price ask_size ask_venue")

EMPTY_NBBO = NbboResult(0, 0, 0, 0, 0, 0, 0, 0)
EMPTY_LEVEL = (0, 0, 0)
EMPTY_MONTAGE = ((EMPTY_LEVEL,) * LEVELS, (EMPTY_LEVEL,) * LEVELS)


def bid_key(venue, quote, tie_rule, rank):
    if tie_rule == TIE_SIZE_TIME_RANK:
        return (-quote.bid_price, -quote.bid_size, quote.time, rank[venue], venue)
    return (-quote.bid_price, quote.time, rank[venue], venue)


def ask_key(venue, quote, tie_rule, rank):
    if tie_rule == TIE_SIZE_TIME_RANK:
        return (quote.ask_price, -quote.ask_size, quote.time, rank[venue], venue)
    return (quote.ask_price, quote.time, rank[venue], venue)


def bid_eligible(venue, quote, mask):
    return quote is not None and (mask >> venue & 1) and quote.bid_size != 0


def ask_eligible(venue, quote, mask):
    return quote is not None and (mask >> venue & 1) and quote.ask_size != 0


def select_nbbo(row, mask, tie_rule, rank):
    """row is a list of NUM_VENUES quotes (None for no quote)."""
    best_bid = None
    best_ask = None
    for venue, quote in enumerate(row):
        if bid_eligible(venue, quote, mask):
            key = bid_key(venue, quote, tie_rule, rank)
            if best_bid is None or key < best_bid[0]:
                best_bid = (key, venue, quote)
        if ask_eligible(venue, quote, mask):
            key = ask_key(venue, quote, tie_rule, rank)
            if best_ask is None or key < best_ask[0]:
                best_ask = (key, venue, quote)
    bid = (1, best_bid[2].bid_price, best_bid[2].bid_size, best_bid[1]) if best_bid else (0, 0, 0, 0)
    ask = (1, best_ask[2].ask_price, best_ask[2].ask_size, best_ask[1]) if best_ask else (0, 0, 0, 0)
    return NbboResult(bid[0], bid[1], bid[2], bid[3], ask[0], ask[1], ask[2], ask[3])


def select_montage(row, mask):
    bids = {}
    asks = {}
    for venue, quote in enumerate(row):
        if bid_eligible(venue, quote, mask):
            size, venues = bids.get(quote.bid_price, (0, 0))
            bids[quote.bid_price] = (size + quote.bid_size, venues | 1 << venue)
        if ask_eligible(venue, quote, mask):
            size, venues = asks.get(quote.ask_price, (0, 0))
            asks[quote.ask_price] = (size + quote.ask_size, venues | 1 << venue)
    bid_levels = [(price,) + bids[price] for price in sorted(bids, reverse=True)][:LEVELS]
    ask_levels = [(price,) + asks[price] for price in sorted(asks)][:LEVELS]
    bid_levels += [EMPTY_LEVEL] * (LEVELS - len(bid_levels))
    ask_levels += [EMPTY_LEVEL] * (LEVELS - len(ask_levels))
    return (tuple(bid_levels), tuple(ask_levels))


def consolidate(build, row, mask, config):
    if build == "nbbo":
        return select_nbbo(row, mask, config.tie_rule, config.rank)
    return select_montage(row, mask)


def empty_result(build):
    return EMPTY_NBBO if build == "nbbo" else EMPTY_MONTAGE


def market_flags(build, result):
    if build == "nbbo":
        bid_valid, bid_price = result.bid_valid, result.bid_price
        ask_valid, ask_price = result.ask_valid, result.ask_price
    else:
        bid_valid = result[0][0][2] != 0
        ask_valid = result[1][0][2] != 0
        bid_price = result[0][0][0]
        ask_price = result[1][0][0]
    flags = 0
    if bid_valid:
        flags |= FLAG_BID_VALID
    if ask_valid:
        flags |= FLAG_ASK_VALID
    if bid_valid and ask_valid and bid_price == ask_price:
        flags |= FLAG_LOCKED
    if bid_valid and ask_valid and bid_price > ask_price:
        flags |= FLAG_CROSSED
    return flags


# Egress beats

Beat = namedtuple("Beat", "sequence epoch symbol cause flags stamp result reserved")


def encode_beat(build, sequence, epoch, symbol, cause, flags, stamp, result):
    """stamp is the full 64-bit stamp; the nbbo beat keeps bits [15:0]."""
    flags |= market_flags(build, result)
    value = (put(sequence, 0, 64) | put(epoch, 64, 16) | put(symbol, 80, 16)
             | put(cause, 96, 4))
    if build == "nbbo":
        value |= (put(result.bid_venue, 100, 4) | put(result.ask_venue, 104, 4)
                  | put(flags, 108, 8) | put(result.bid_price, 128, 32)
                  | put(result.ask_price, 160, 32) | put(result.bid_size, 192, 24)
                  | put(result.ask_size, 216, 24) | put(stamp & 0xFFFF, 240, 16))
        return value
    value |= put(flags, 100, 8) | put(stamp, 128, 64)
    for side, base in ((0, 192), (1, 572)):
        for level, (price, size, venues) in enumerate(result[side]):
            low = base + 76 * level
            value |= put(price, low, 32) | put(size, low + 32, 28) | put(venues, low + 60, 16)
    return value


def decode_beat(build, value):
    sequence = field(value, 0, 64)
    epoch = field(value, 64, 16)
    symbol = field(value, 80, 16)
    cause = field(value, 96, 4)
    if build == "nbbo":
        flags = field(value, 108, 8)
        result = NbboResult(
            flags & 1, field(value, 128, 32), field(value, 192, 24), field(value, 100, 4),
            flags >> 1 & 1, field(value, 160, 32), field(value, 216, 24), field(value, 104, 4))
        stamp = field(value, 240, 16)
        reserved = field(value, 116, 12) | (flags & 0x80)
        return Beat(sequence, epoch, symbol, cause, flags, stamp, result, reserved)
    flags = field(value, 100, 8)
    stamp = field(value, 128, 64)
    sides = []
    for base in (192, 572):
        levels = []
        for level in range(LEVELS):
            bits = value >> (base + 76 * level)
            levels.append((bits & 0xFFFFFFFF, bits >> 32 & 0xFFFFFFF, bits >> 60 & 0xFFFF))
        sides.append(tuple(levels))
    reserved = field(value, 108, 20) | field(value, 952, 72) | (flags & 0x80)
    return Beat(sequence, epoch, symbol, cause, flags, stamp, tuple(sides), reserved)


def beat_hex(build, value):
    return "%0*x" % (BEAT_BITS[build] // 4, value)


# Venue ingress

Entry = namedtuple(
    "Entry", "venue index cycle stamp symbol clear quote gap_sequence sequence")


class VenueIngress:
    def __init__(self, venue):
        self.venue = venue
        self.expected = None
        self.resync = False
        self.sequence_gap = False
        self.live_time = 0
        self.accepted = 0
        self.rejected = 0
        self.dropped = 0

    def validate(self, record, num_symbols):
        """Return 'heartbeat', 'reject' or 'valid', and whether the record is ahead."""
        if record.heartbeat:
            return "heartbeat", False
        ahead = False
        if self.expected is None or self.resync:
            self.resync = False
        elif record.sequence < self.expected:
            return "reject", False
        elif record.sequence > self.expected:
            ahead = True
        self.expected = (record.sequence + 1) & ((1 << 64) - 1)
        if ahead:
            self.sequence_gap = True
        if record.symbol >= num_symbols:
            return "reject", ahead
        if (not record.clear and record.bid_size and record.ask_size
                and record.bid_price >= record.ask_price):
            return "reject", ahead
        return "valid", ahead


def quote_of(record, stamp):
    if record.clear:
        return None
    return Quote(record.bid_price, record.bid_size, record.ask_price, record.ask_size, stamp)


def effective_mask(config, halt, stale):
    return config.mask & ~halt & ~stale & 0xFFFF


# Time input

class TimeLine:
    def __init__(self, t0=0, step=1):
        self.t0 = t0
        self.step = step
        self.jumps = []

    def at(self, cycle):
        value = self.t0 + self.step * max(cycle, 0)
        for start, delta in self.jumps:
            if cycle >= start:
                value += delta
        return value


# Stimulus events

Event = namedtuple("Event", "kind cycle args")


def parse_stim(text):
    events = []
    timeline = TimeLine()
    for number, raw in enumerate(text.splitlines(), 1):
        line = raw.split("#", 1)[0].split()
        if not line:
            continue
        kind = line[0]
        if kind == "TIME":
            timeline.t0, timeline.step = int(line[1]), int(line[2])
            continue
        if kind == "JUMP":
            timeline.jumps.append((int(line[1]), int(line[2])))
        cycle = int(line[1])
        if kind == "BEAT":
            args = (int(line[2]), int(line[3], 16))
        elif kind == "WRITE":
            strb = 0xF
            slverr = "SLVERR" in line[4:]
            rest = [word for word in line[4:] if word != "SLVERR"]
            if rest:
                strb = int(rest[0], 16)
            args = (int(line[2], 16), int(line[3], 16), strb, slverr)
        elif kind == "READ":
            slverr = "SLVERR" in line[4:]
            rest = [word for word in line[4:] if word != "SLVERR"]
            mask = int(rest[0], 16) if rest else 0xFFFFFFFF
            args = (int(line[2], 16), int(line[3], 16), mask, slverr)
        elif kind in ("READY", "END", "JUMP", "RESET", "READYRAND"):
            args = tuple(int(word) for word in line[2:])
        else:
            raise ValueError("stim line %d: unknown event %r" % (number, kind))
        events.append(Event(kind, cycle, args))
    return events, timeline


def split_segments(events, timeline):
    """Cut a stimulus at its resets into (events, timeline) per segment.

    time_ns holds its value of the cycle before a reset through reset and
    initialization, and the next segment steps on from there.
    """
    segments = []
    current = []
    line = TimeLine(timeline.t0, timeline.step)
    for event in events:
        if event.kind == "RESET":
            segments.append((current, line))
            line = TimeLine(line.at(event.cycle - 1), timeline.step)
            current = []
            continue
        if event.kind == "JUMP":
            line.jumps.append((event.cycle, event.args[0]))
        current.append(event)
    segments.append((current, line))
    return segments


# Exact-order model

class AmbiguousOrder(Exception):
    pass


class Block:
    """Transaction model for cases whose order the specification decides.

    Every venue must be conforming and egress never held long enough to drop,
    so ops are applied in stamp order with ties to the lower venue, and a
    control write takes effect at its own cycle.
    """

    SWEEP_CYCLES = SWEEP_PERIOD * NUM_SYMBOLS + 1000

    def __init__(self, build, num_symbols=NUM_SYMBOLS, t0=0, step=1):
        self.build = build
        self.num_symbols = num_symbols
        self.timeline = TimeLine(t0, step)
        self.beats = []
        self.beat_cycles = []
        self.reads = []
        self.cycle = 0
        self.reset()

    def reset(self):
        self.shadow = Config()
        self.active = Config()
        self.epoch = 0
        self.halt = 0
        self.stale = 0
        self.gap = 0
        self.commit_error = 0
        self.sequence = 0
        self.rows = {}
        self.published = {}
        self.venues = [VenueIngress(v) for v in range(NUM_VENUES)]
        self.max_depth = [0] * NUM_VENUES
        self.depth_known = [True] * NUM_VENUES
        self.last_store = [None] * NUM_VENUES
        self.sweep_pointer = 0
        self.sweep_pointer_known = True
        self.sweep_start = None
        self.sweep_publish_until = -1
        self.last_live_cycle = -1
        self.out_seq_hi_capture = 0
        self.counter_capture = 0
        self.recent_stores = []

    # Control port

    def write(self, cycle, address, data, strb=0xF):
        address &= 0xFFC
        data &= strobe_mask(strb)
        if address == REG_COMMIT:
            if data & 1:
                self.commit(cycle)
            return OKAY
        if address == REG_HALT:
            old_mask = self.mask()
            self.halt = apply_strobe(self.halt, data, strb) & 0xFFFF
            self.mask_changed(cycle, old_mask)
            return OKAY
        if address == REG_GAP:
            self.gap &= ~data & 0xFFFF
            return OKAY
        if address == REG_COMMIT_ERROR:
            self.commit_error &= ~data & 1
            return OKAY
        if address == REG_RESYNC:
            for venue in range(NUM_VENUES):
                if data >> venue & 1:
                    self.venues[venue].resync = True
            return OKAY
        if address == REG_COUNTER_CLEAR:
            for venue in range(NUM_VENUES):
                if data >> venue & 1:
                    ingress = self.venues[venue]
                    ingress.accepted = ingress.rejected = ingress.dropped = 0
                    self.max_depth[venue] = 0
            return OKAY
        if SHADOW_BASE <= address < SHADOW_BASE + 0x200:
            if self.shadow.locate(address - SHADOW_BASE) is None:
                return SLVERR
            self.shadow.write(address - SHADOW_BASE, data, strb)
            return OKAY
        return SLVERR

    def read(self, address):
        """Return (data, response) as the register reads after the drain."""
        address &= 0xFFC
        if address == REG_ID:
            return ID_VALUE, OKAY
        if address == REG_BUILD:
            return (self.num_symbols << 16 | NUM_VENUES << 8
                    | int(self.build == "montage")), OKAY
        if address in (REG_COMMIT, REG_COUNTER_CLEAR):
            return 0, OKAY
        if address == REG_STATUS:
            return STATUS_INIT_DONE | (STATUS_COMMIT_ERROR if self.commit_error else 0), OKAY
        if address == REG_EPOCH:
            return self.epoch, OKAY
        if address == REG_HALT:
            return self.halt, OKAY
        if address == REG_STALE:
            return self.stale, OKAY
        if address == REG_GAP:
            return self.gap, OKAY
        if address == REG_COMMIT_ERROR:
            return self.commit_error, OKAY
        if address == REG_RESYNC:
            return sum(1 << v for v in range(NUM_VENUES) if self.venues[v].resync), OKAY
        if address == REG_OUT_SEQ_LO:
            self.out_seq_hi_capture = self.sequence >> 32
            return self.sequence & 0xFFFFFFFF, OKAY
        if address == REG_OUT_SEQ_HI:
            return self.out_seq_hi_capture, OKAY
        for base, config in ((SHADOW_BASE, self.shadow), (ACTIVE_BASE, self.active)):
            if base <= address < base + 0x200:
                if config.locate(address - base) is None:
                    return 0, SLVERR
                return config.read(address - base), OKAY
        if COUNTER_BASE <= address < COUNTER_BASE + COUNTER_STRIDE * NUM_VENUES:
            venue = (address - COUNTER_BASE) // COUNTER_STRIDE
            offset = (address - COUNTER_BASE) % COUNTER_STRIDE
            ingress = self.venues[venue]
            counts = {CNT_ACCEPTED: ingress.accepted, CNT_REJECTED: ingress.rejected,
                      CNT_DROPPED: ingress.dropped}
            if offset in counts:
                self.counter_capture = counts[offset] >> 32 & 0xFFFF
                return counts[offset] & 0xFFFFFFFF, OKAY
            if offset in (CNT_ACCEPTED + 4, CNT_REJECTED + 4, CNT_DROPPED + 4):
                return self.counter_capture, OKAY
            if offset == CNT_MAX_DEPTH:
                return self.max_depth[venue], OKAY
            return 0, OKAY
        return 0, SLVERR

    def commit(self, cycle):
        if not self.shadow.acceptable():
            self.commit_error = 1
            return
        old_mask = self.mask()
        self.active = self.shadow.copy()
        self.epoch = (self.epoch + 1) & 0xFFFF
        if self.active.stale_timeout:
            raise AmbiguousOrder("staleness is decided by time and needs rules mode")
        self.start_sweep(cycle)

    def mask(self):
        return effective_mask(self.active, self.halt, self.stale)

    def mask_changed(self, cycle, old_mask):
        if self.mask() != old_mask:
            self.start_sweep(cycle)

    # Sweep

    def start_sweep(self, cycle):
        active = self.sweep_start is not None and cycle < self.sweep_start + self.SWEEP_CYCLES
        if active:
            self.sweep_pointer_known = False
        self.sweep_start = cycle
        order = [(self.sweep_pointer + k) % self.num_symbols for k in range(self.num_symbols)]
        changed = [s for s in order if s in self.rows and self.result(s) != self.published.get(s, empty_result(self.build))]
        if not changed:
            return
        if not self.sweep_pointer_known or cycle <= self.last_live_cycle + 200:
            raise AmbiguousOrder("sweep beats at cycle %d meet live traffic or an earlier sweep" % cycle)
        for symbol in changed:
            self.publish(symbol, 0, FLAG_SWEEP, 0, self.result(symbol))
        self.sweep_publish_until = cycle + self.SWEEP_CYCLES

    def result(self, symbol):
        row = self.rows.get(symbol, [None] * NUM_VENUES)
        return consolidate(self.build, row, self.mask(), self.active)

    def publish(self, symbol, cause, flags, stamp, result):
        value = encode_beat(self.build, self.sequence, self.epoch, symbol, cause, flags, stamp, result)
        self.beats.append(value)
        self.beat_cycles.append(self.cycle)
        self.sequence += 1
        self.published[symbol] = result

    # Venue beats

    def accept(self, cycle, venue, data):
        if cycle <= self.sweep_publish_until:
            raise AmbiguousOrder("venue beat at cycle %d during a publishing sweep" % cycle)
        stamp = self.timeline.at(cycle)
        record = decode_record(data)
        ingress = self.venues[venue]
        verdict, ahead = ingress.validate(record, self.num_symbols)
        if ahead:
            self.gap |= 1 << venue
        if verdict == "reject":
            ingress.rejected += 1
            return
        ingress.accepted += 1
        ingress.live_time = stamp
        if verdict == "heartbeat":
            return
        gap = ingress.sequence_gap
        ingress.sequence_gap = False
        self.track_depth(cycle, venue)
        self.last_live_cycle = cycle
        row = self.rows.setdefault(record.symbol, [None] * NUM_VENUES)
        row[venue] = quote_of(record, stamp)
        result = self.result(record.symbol)
        if gap or result != self.published.get(record.symbol, empty_result(self.build)):
            self.publish(record.symbol, venue, FLAG_LIVE | (FLAG_GAP if gap else 0), stamp, result)

    def track_depth(self, cycle, venue):
        # Depth is decided only when every entry has left before the venue's next one.
        self.recent_stores = [c for c in self.recent_stores if c > cycle - 100] + [cycle]
        previous = self.last_store[venue]
        if (previous is not None and cycle - previous < 100) or len(self.recent_stores) > 16:
            self.depth_known[venue] = False
        self.last_store[venue] = cycle
        self.max_depth[venue] = max(self.max_depth[venue], 1)

    # Run a whole stimulus

    def run(self, events, timeline):
        self.timeline = timeline
        for event in sorted(events, key=lambda e: (e.cycle, EVENT_ORDER[e.kind],
                                                   e.args[0] if e.kind == "BEAT" else 0)):
            self.cycle = event.cycle
            if event.kind == "BEAT":
                self.accept(event.cycle, *event.args)
            elif event.kind == "READ":
                self.reads.append((event.cycle, event.args[0]) + self.read(event.args[0]))
            elif event.kind == "WRITE":
                address, data, strb, _ = event.args
                self.write(event.cycle, address, data, strb)
            elif event.kind in ("RESET", "READYRAND"):
                raise AmbiguousOrder("%s needs rules mode" % event.kind)
            elif event.kind == "READY" and event.args[0] == 0:
                raise AmbiguousOrder("held egress needs rules mode")
        return self.beats


EVENT_ORDER = {"TIME": 0, "JUMP": 0, "WRITE": 1, "READ": 2, "READY": 3,
               "READYRAND": 3, "BEAT": 4, "RESET": 5, "END": 6}


# Storage while nothing is issued

def held_storage(arrivals, pool_limits):
    """Count stored and dropped entries per venue while the issue stage is stopped.

    arrivals is a list of (cycle, venue) of valid records. Each venue's spill
    register is taken to reach the pool before the venue's next record.
    """
    reserved = [0] * NUM_VENUES
    pool = [0] * NUM_VENUES
    spill = [False] * NUM_VENUES
    stored = [0] * NUM_VENUES
    dropped = [0] * NUM_VENUES
    for _, venue in sorted(arrivals):
        if spill[venue] and sum(pool) < POOL_DEPTH:
            spill[venue] = False
            pool[venue] += 1
        if reserved[venue] < RESERVED_DEPTH and not pool[venue] and not spill[venue]:
            reserved[venue] += 1
            stored[venue] += 1
        elif spill[venue] or pool[venue] + 1 > pool_limits[venue]:
            dropped[venue] += 1
        else:
            spill[venue] = True
            stored[venue] += 1
    return stored, dropped


# Ingress classification of a whole run

class IngressRun:
    """Classify accepted beats in acceptance order.

    accepts holds (cycle, venue, stamp, value) and resyncs holds
    (cycle, mask) with the cycle from which the request applies.
    """

    def __init__(self, accepts, resyncs, num_symbols=NUM_SYMBOLS):
        self.venues = [VenueIngress(v) for v in range(NUM_VENUES)]
        self.entries = [[] for _ in range(NUM_VENUES)]
        self.heartbeats = [0] * NUM_VENUES
        self.rejected = [0] * NUM_VENUES
        self.refresh = [[] for _ in range(NUM_VENUES)]
        self.sequence_gap_cycles = [[] for _ in range(NUM_VENUES)]
        pending = sorted(resyncs)
        for cycle, venue, stamp, value in sorted(accepts, key=lambda a: (a[0], a[1])):
            while pending and pending[0][0] <= cycle:
                _, mask = pending.pop(0)
                for v in range(NUM_VENUES):
                    if mask >> v & 1:
                        self.venues[v].resync = True
            ingress = self.venues[venue]
            record = decode_record(value)
            verdict, ahead = ingress.validate(record, num_symbols)
            if ahead:
                self.sequence_gap_cycles[venue].append(cycle)
            if verdict == "reject":
                self.rejected[venue] += 1
                continue
            self.refresh[venue].append((cycle, stamp))
            if verdict == "heartbeat":
                self.heartbeats[venue] += 1
                continue
            entry = Entry(venue, len(self.entries[venue]), cycle, stamp, record.symbol,
                          record.clear, quote_of(record, stamp), ingress.sequence_gap,
                          record.sequence)
            ingress.sequence_gap = False
            self.entries[venue].append(entry)
