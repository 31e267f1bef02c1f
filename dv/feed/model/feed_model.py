# Feed handler reference model

import bisect
import random
import struct

WINDOW = 512
HALF_WINDOW = WINDOW // 2
MIN_MESSAGE = 6
MAX_MESSAGE = 64
MAX_GAP = 65535
EGRESS_DEPTH = 8
PACKET_HEADER = 20
MIN_FRAME = 60
MAX_FRAME = 1518
VLAN_TAG = 4
MAX_PAYLOAD = MAX_FRAME - 14 - 20 - 8
HEARTBEAT = 0
END_OF_SESSION = 0xFFFF

INPUTS = ("A", "B", "R")
INPUT_A, INPUT_B, INPUT_RECOVERY = 0, 1, 2
SOURCE_NONE = 3
KIND_MESSAGE, KIND_GAP, KIND_END = 0, 1, 2

# Cycles within which events of the two lines may reach the arbiter in either order
ORDER_MARGIN = 40

# Cycle terms of the stall bound: each timer decision, the late start of the
# first timer, the drain, and one hold of the loss by each input
DECISION_CYCLES = 3
LATE_START_CYCLES = 2
DRAIN_CYCLES = 5

# Cycles allowed from the move of E to the gap beat's first valid cycle on the egress
GAP_BEAT_CYCLES = 8

# Verdicts in the order of the frame checks
VERDICTS = ("DISABLED", "MAC_ERROR", "LENGTH", "PROTOCOL", "VERSION", "HEADER_CHECKSUM", "FRAGMENT",
            "ADDRESS", "PORT", "UDP_LENGTH", "UDP_CHECKSUM", "SHORT", "SESSION", "NO_ROOM")

# Counter offsets of each input and of the feed
INPUT_COUNTERS = ("FRAMES", "ACCEPTED", "DROP_MAC_ERROR", "DROP_LENGTH", "DROP_VERSION", "DROP_HEADER_CHECKSUM",
                  "DROP_FRAGMENT", "DROP_PROTOCOL", "DROP_ADDRESS", "DROP_PORT", "DROP_UDP_LENGTH",
                  "DROP_UDP_CHECKSUM", "DROP_SHORT", "DROP_SESSION", "DROP_DISABLED", "DROP_NO_ROOM", "MALFORMED",
                  "SKIPPED", "HEARTBEATS", "END_PACKETS", "MESSAGES", "DUPLICATES", "LAST_GOOD_TIME")
FEED_COUNTERS = ("DELIVERED", "GAPS_OPENED", "GAPS_FILLED", "REQUESTS", "REPEATS", "RECOVERED", "LOST", "FORCED")


def input_counter_address(index, name):
    return 0x400 + 256 * index + 8 * INPUT_COUNTERS.index(name)


def feed_counter_address(name):
    return 0x700 + 8 * FEED_COUNTERS.index(name)


# Registers
ID = 0x000
PARAMETERS = 0x004
CONTROL = 0x008
STATUS = 0x00C
INTERRUPT_STATUS = 0x010
INTERRUPT_MASK = 0x014
COUNTER_CLEAR = 0x018
START_SEQ_LO = 0x020
START_SEQ_HI = 0x024
EXPECTED_LO = 0x028
EXPECTED_HI = 0x02C
HIGHEST_LO = 0x030
HIGHEST_HI = 0x034
WINDOW_PEAK = 0x038
AB_WAIT = 0x040
REQUEST_TIMEOUT = 0x044
RETRY_LIMIT = 0x048
MAX_REQUEST = 0x04C
LINE_TIMEOUT = 0x050
SESSION_0 = 0x060
SESSION_1 = 0x064
SESSION_2 = 0x068
FILTER_BASE = 0x080
TEMPLATE_BASE = 0x100
CONTROL_ENABLE = 1
CONTROL_RECOVERY = 2
BLOCK_ID = 0x47460100
PARAMETERS_VALUE = 0x40200A09
OKAY, SLVERR = 0, 2

# Registers the testbench reads at the end of a run
READBACK = (("STATUS", STATUS), ("INTERRUPT_STATUS", INTERRUPT_STATUS), ("CONTROL", CONTROL),
            ("START_SEQ_LO", START_SEQ_LO), ("START_SEQ_HI", START_SEQ_HI), ("AB_WAIT", AB_WAIT),
            ("REQUEST_TIMEOUT", REQUEST_TIMEOUT), ("RETRY_LIMIT", RETRY_LIMIT), ("MAX_REQUEST", MAX_REQUEST),
            ("LINE_TIMEOUT", LINE_TIMEOUT), ("SESSION_0", SESSION_0), ("SESSION_1", SESSION_1),
            ("SESSION_2", SESSION_2), ("INTERRUPT_MASK", INTERRUPT_MASK), ("WINDOW_PEAK", WINDOW_PEAK),
            ("EXPECTED_LO", EXPECTED_LO), ("HIGHEST_LO", HIGHEST_LO))


def ones_sum(data):
    """Ones' complement sum of 16-bit big-endian words, folded to 16 bits."""
    if len(data) % 2:
        data = data + b"\0"
    total = 0
    for index in range(0, len(data), 2):
        total += data[index] << 8 | data[index + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def checksum(data):
    return ~ones_sum(data) & 0xFFFF


# Messages and packets
def message_bytes(seq, length):
    """Content of message seq, a function of its number alone."""
    rng = random.Random(seq * 7919 + length)
    head = struct.pack(">Q", seq)[-4:]
    body = bytes(rng.randrange(256) for _ in range(length - 4))
    return (head + body)[:length]


def packet(session, seq, messages, count=None, trailer=b""):
    """MoldUDP64 packet; messages is a list of byte strings."""
    count = len(messages) if count is None else count
    body = b"".join(struct.pack(">H", len(message)) + message for message in messages)
    return session + struct.pack(">QH", seq, count) + body + trailer


class Network:
    """Addresses and ports of one line."""

    def __init__(self, destination_mac=0x01005E000001, source_mac=0x02AABBCCDD01, source_address=0x0A000001,
                 destination_address=0xE0000001, source_port=30000, destination_port=26400):
        self.destination_mac = destination_mac
        self.source_mac = source_mac
        self.source_address = source_address
        self.destination_address = destination_address
        self.source_port = source_port
        self.destination_port = destination_port


class FrameShape:
    """How a payload is framed, with the impairments that the frame checks see."""

    def __init__(self, **options):
        self.vlan = options.get("vlan", False)
        self.ip_options = options.get("ip_options", 0)
        self.udp_checksum = options.get("udp_checksum", True)
        self.ttl = options.get("ttl", 64)
        self.identification = options.get("identification", 0)
        self.ethertype = options.get("ethertype", 0x0800)
        self.version = options.get("version", 4)
        self.ihl = options.get("ihl")
        self.flags_fragment = options.get("flags_fragment", 0x4000)
        self.protocol = options.get("protocol", 17)
        self.bad_header_checksum = options.get("bad_header_checksum", False)
        self.bad_udp_checksum = options.get("bad_udp_checksum", False)
        self.total_length_delta = options.get("total_length_delta", 0)
        self.udp_length_delta = options.get("udp_length_delta", 0)
        self.padding = options.get("padding", 0)
        self.truncate = options.get("truncate")
        self.destination_address = options.get("destination_address")
        self.destination_port = options.get("destination_port")


def build_frame(payload, network, shape=None):
    shape = shape or FrameShape()
    options = bytes((0x01,) * (4 * shape.ip_options))
    ihl = shape.ihl if shape.ihl is not None else 5 + shape.ip_options
    destination_address = network.destination_address if shape.destination_address is None \
        else shape.destination_address
    destination_port = network.destination_port if shape.destination_port is None else shape.destination_port
    udp_length = 8 + len(payload) + shape.udp_length_delta
    total_length = 20 + len(options) + 8 + len(payload) + shape.total_length_delta

    # IPv4 header
    header = struct.pack(">BBHHHBBHII", shape.version << 4 | ihl & 0xF, 0, total_length & 0xFFFF,
                         shape.identification, shape.flags_fragment, shape.ttl, shape.protocol, 0,
                         network.source_address, destination_address) + options
    header_checksum = checksum(header) ^ (0x5A5A if shape.bad_header_checksum else 0)
    header = header[:10] + struct.pack(">H", header_checksum) + header[12:]

    # UDP header and checksum over the pseudo-header
    udp = struct.pack(">HHHH", network.source_port, destination_port, udp_length & 0xFFFF, 0) + payload
    udp_checksum = 0
    if shape.udp_checksum:
        pseudo = struct.pack(">IIBBH", network.source_address, destination_address, 0, 17, len(udp))
        udp_checksum = checksum(pseudo + udp) or 0xFFFF
        if shape.bad_udp_checksum:
            udp_checksum = udp_checksum ^ 0x0101 or 0x0101
    udp = udp[:6] + struct.pack(">H", udp_checksum) + udp[8:]

    # Ethernet header
    ethernet = network.destination_mac.to_bytes(6, "big") + network.source_mac.to_bytes(6, "big")
    if shape.vlan:
        ethernet += struct.pack(">HH", 0x8100, 0x0064)
    ethernet += struct.pack(">H", shape.ethertype)
    frame = ethernet + header + udp
    if len(frame) < MIN_FRAME:
        frame += bytes(MIN_FRAME - len(frame))
    frame += bytes(shape.padding)
    if shape.truncate is not None:
        frame = frame[:shape.truncate]
    return frame


# Frame checks
class InputConfig:
    def __init__(self, address, port):
        self.address = address
        self.port = port


def frame_verdict(frame, tuser, filter_config, session=None, enabled=True, keep_ok=True):
    """Verdict of one frame, the first failing check in the order of the table."""
    if not enabled:
        return "DISABLED"
    if tuser:
        return "MAC_ERROR"
    vlan = len(frame) >= 14 and frame[12:14] == b"\x81\x00"
    limit = MAX_FRAME + (VLAN_TAG if vlan else 0)
    if len(frame) < MIN_FRAME or len(frame) > limit or not keep_ok:
        return "LENGTH"
    start = 18 if vlan else 14
    if frame[start - 2:start] != b"\x08\x00":
        return "PROTOCOL"
    version = frame[start] >> 4
    ihl = frame[start] & 0xF
    if version != 4 or ihl < 5 or len(frame) < start + 4 * ihl + 8:
        return "VERSION"
    header = frame[start:start + 4 * ihl]
    if ones_sum(header) != 0xFFFF:
        return "HEADER_CHECKSUM"
    flags_fragment = struct.unpack(">H", header[6:8])[0]
    if flags_fragment & 0x2000 or flags_fragment & 0x1FFF:
        return "FRAGMENT"
    if header[9] != 17:
        return "PROTOCOL"
    if struct.unpack(">I", header[16:20])[0] != filter_config.address:
        return "ADDRESS"
    udp_start = start + 4 * ihl
    if struct.unpack(">H", frame[udp_start + 2:udp_start + 4])[0] != filter_config.port:
        return "PORT"
    total_length = struct.unpack(">H", header[2:4])[0]
    udp_length = struct.unpack(">H", frame[udp_start + 4:udp_start + 6])[0]
    if start + total_length > len(frame) or udp_length != total_length - 4 * ihl:
        return "UDP_LENGTH"
    datagram = frame[udp_start:start + total_length]
    if struct.unpack(">H", frame[udp_start + 6:udp_start + 8])[0] != 0:
        pseudo = header[12:20] + struct.pack(">BBH", 0, 17, udp_length)
        if ones_sum(pseudo + datagram) != 0xFFFF:
            return "UDP_CHECKSUM"
    payload = datagram[8:]
    if len(payload) < PACKET_HEADER:
        return "SHORT"
    if session is not None and payload[:10] != session:
        return "SESSION"
    return "GOOD"


def frame_payload(frame):
    start = 18 if frame[12:14] == b"\x81\x00" else 14
    ihl = frame[start] & 0xF
    udp_start = start + 4 * ihl
    udp_length = struct.unpack(">H", frame[udp_start + 4:udp_start + 6])[0]
    return frame[udp_start + 8:udp_start + udp_length]


# Splitter
class Packet:
    def __init__(self, session, seq, count, messages, malformed):
        self.session = session
        self.seq = seq
        self.count = count
        self.messages = messages
        self.malformed = malformed

    @property
    def kind(self):
        if self.count == HEARTBEAT:
            return "heartbeat"
        if self.count == END_OF_SESSION:
            return "end"
        return "messages"


def split(payload):
    """Messages of a packet up to its first fault, and whether it is malformed."""
    session = payload[:10]
    seq, count = struct.unpack(">QH", payload[10:20])
    if count in (HEARTBEAT, END_OF_SESSION):
        return Packet(session, seq, count, [], len(payload) > PACKET_HEADER)
    messages = []
    offset = PACKET_HEADER
    for _ in range(count):
        if offset + 2 > len(payload):
            return Packet(session, seq, count, messages, True)
        length = struct.unpack(">H", payload[offset:offset + 2])[0]
        if length < MIN_MESSAGE or length > MAX_MESSAGE or offset + 2 + length > len(payload):
            return Packet(session, seq, count, messages, True)
        messages.append(payload[offset + 2:offset + 2 + length])
        offset += 2 + length
    return Packet(session, seq, count, messages, offset != len(payload))


# Case description
class Frame:
    def __init__(self, index, source, cycle, data, tuser=False, keep_ok=True, phase=0):
        self.index = index
        self.phase = phase
        self.source = source
        self.cycle = cycle
        self.data = data
        self.tuser = tuser
        self.keep_ok = keep_ok

        # A frame sent delay cycles after request frame number trigger starts;
        # cycle is then only the model's estimate
        self.trigger = None
        self.delay = 0

    @property
    def beats(self):
        return (len(self.data) + 7) // 8


class Case:
    """Everything the testbench drives, and what the model needs to judge the outcome."""

    def __init__(self, name, seed):
        self.name = name
        self.seed = seed
        self.session = b"GEBZE00001"
        self.session_check = True
        self.networks = [Network(destination_address=0xE0000001, destination_port=26400),
                         Network(source_mac=0x02AABBCCDD02, destination_address=0xE0000002, destination_port=26401),
                         Network(destination_mac=0x02000000AA01, source_mac=0x02AABBCCDD03,
                                 destination_address=0x0A0000FE, destination_port=26500)]
        self.template = Network(destination_mac=0x02AABBCCDD03, source_mac=0x02000000AA01,
                                source_address=0x0A0000FE, destination_address=0x0A000003, source_port=26500,
                                destination_port=27000)
        self.type_of_service = 0x10
        self.time_to_live = 32
        self.start_seq = 0
        self.recovery_enable = True
        self.ab_wait = 400
        self.request_timeout = 4000
        self.retry_limit = 3
        self.max_request = WINDOW
        self.line_timeout = 0
        self.time_step = 2
        self.frames = []
        self.timed_writes = []
        self.server = {"mode": "prompt", "delay": 20, "per_packet": 40, "fraction": 100}
        self.server_impair = 0
        self.aligns = []
        self.egress = ("ready", 0, 0)
        self.request_ready = ("ready", 0, 0)
        self.watchdog = 200000
        self.settle = 400
        self.messages = {}
        self.end_number = None
        self.done_at = None
        self.backpressure = False
        self.server_late_risk = False
        self.clean = False
        self.disable_at = None

        # Control-port script, phases and the measurements a case asks for
        self.ops = []
        self.setup = True
        self.time_start = 1000
        self.done_script = False
        self.phase = 0
        self.split = None
        self.disabled_spans = []
        self.latency_goal = None
        self.backlog_release = None
        self.throughput = False
        self.window_peak = None
        self.status_check = True
        self.end_beats = 1
        self.flags = {}
        self.extra_rules = []
        self.forced_lost = []
        self.loss_after_write = None

    def op(self, kind, *arguments, cycle=-1, tag="-"):
        """Append a control-port step; cycle -1 runs it as soon as the step before has finished."""
        self.ops.append((cycle, kind, list(arguments), tag))

    def add_frame(self, source, cycle, data, tuser=False, keep_ok=True):
        frame = Frame(len(self.frames), source, cycle, data, tuser, keep_ok, self.phase)
        self.frames.append(frame)
        return frame

    def timers(self):
        """AB_WAIT, REQUEST_TIMEOUT and RETRY_LIMIT once the timed writes have landed."""
        values = {AB_WAIT: self.ab_wait, REQUEST_TIMEOUT: self.request_timeout, RETRY_LIMIT: self.retry_limit}
        for _, address, data, _ in self.timed_writes:
            if address in values:
                values[address] = data
        return values[AB_WAIT], values[REQUEST_TIMEOUT], values[RETRY_LIMIT]

    def filter(self, index):
        return InputConfig(self.networks[index].destination_address, self.networks[index].destination_port)

    def register_writes(self):
        """Configuration written before the feed is enabled, ending with the enable."""
        writes = [(START_SEQ_LO, self.start_seq & 0xFFFFFFFF), (START_SEQ_HI, self.start_seq >> 32),
                  (AB_WAIT, self.ab_wait), (REQUEST_TIMEOUT, self.request_timeout),
                  (RETRY_LIMIT, self.retry_limit), (MAX_REQUEST, self.max_request),
                  (LINE_TIMEOUT, self.line_timeout)]
        session = self.session
        writes += [(SESSION_0, int.from_bytes(session[0:4], "little")),
                   (SESSION_1, int.from_bytes(session[4:8], "little")),
                   (SESSION_2, int.from_bytes(session[8:10], "little") | (self.session_check << 16))]
        for index in range(3):
            writes += [(FILTER_BASE + 16 * index, self.networks[index].destination_address),
                       (FILTER_BASE + 16 * index + 4, self.networks[index].destination_port)]
        template = self.template
        writes += [(TEMPLATE_BASE + 0x00, template.destination_mac & 0xFFFFFFFF),
                   (TEMPLATE_BASE + 0x04, template.destination_mac >> 32),
                   (TEMPLATE_BASE + 0x08, template.source_mac & 0xFFFFFFFF),
                   (TEMPLATE_BASE + 0x0C, template.source_mac >> 32),
                   (TEMPLATE_BASE + 0x10, template.source_address),
                   (TEMPLATE_BASE + 0x14, template.destination_address),
                   (TEMPLATE_BASE + 0x18, template.source_port << 16 | template.destination_port),
                   (TEMPLATE_BASE + 0x1C, self.type_of_service << 8 | self.time_to_live)]
        writes.append((CONTROL, CONTROL_ENABLE | (CONTROL_RECOVERY if self.recovery_enable else 0)))
        return writes


# Retransmission server
def server_answers(first, count, server, messages):
    """Packets, as (first, count), that the server sends for one request."""
    if server["mode"] == "never":
        return []
    stop = first + count
    if server["mode"] == "partial":
        stop = first + max(1, (count * server["fraction"] + 99) // 100)
    if server["mode"] == "replay":
        stop = max(messages) + 1
    if server["mode"] == "tail":
        first = stop - max(1, (count * server["fraction"] + 99) // 100)
    answers = []
    while first < stop:
        number = 0
        used = PACKET_HEADER
        while first + number < stop and number < server["per_packet"] and first + number in messages \
                and used + 2 + len(messages[first + number]) <= MAX_PAYLOAD:
            used += 2 + len(messages[first + number])
            number += 1
        if number == 0:
            break
        answers.append((first, number))
        first += number
    return answers


# Expected outcome
class Carried:
    """One message as an input offers it."""

    def __init__(self, seq, data, source, frame, cycle):
        self.seq = seq
        self.data = data
        self.source = source
        self.frame = frame
        self.cycle = cycle


class LineEvent:
    """A packet of line A or B as the arbiter sees it: its kind, its number and the H it raises to."""

    def __init__(self, source, position, cycle, beats, kind, seq, top):
        self.source = source
        self.position = position
        self.cycle = cycle
        self.beats = beats
        self.kind = kind
        self.seq = seq
        self.top = top


class Expectation:
    """What the specification allows for a case."""

    def __init__(self):
        self.starts = set()
        self.end_numbers = set()
        self.end_number = None
        self.done_at = None
        self.outcome = {}
        self.sources = {}
        self.carried = {}
        self.counters = []
        self.verdicts = []
        self.packets = [[], [], []]


def judge_frames(case):
    """Verdict and packet of every frame, with the events each input offers."""
    expect = Expectation()
    for frame in case.frames:
        verdict = frame_verdict(frame.data, frame.tuser, case.filter(frame.source),
                                case.session if case.session_check else None, True, frame.keep_ok)
        expect.verdicts.append(verdict)
        if verdict == "GOOD" and frame.phase == case.phase:
            expect.packets[frame.source].append((frame, split(frame_payload(frame.data))))
    return expect


def overlaps(frame, first, last):
    return frame.cycle <= last and frame.cycle + frame.beats - 1 >= first


def disabled_bounds(case, frame):
    """Whether a frame is surely, or possibly, DISABLED by the case's disabled spans."""
    surely = any(overlaps(frame, sure_first, sure_last) for sure_first, sure_last, _, _ in case.disabled_spans)
    maybe = any(overlaps(frame, maybe_first, maybe_last) for _, _, maybe_first, maybe_last in case.disabled_spans)
    return surely, maybe


def enable_split_counters(case, expect, source, frames):
    """Bounds of an input's counters over a run with a disable in it, whose counters keep their values."""
    prefix = INPUTS[source] + "_"
    rules = []
    surely = [frame for frame in frames if disabled_bounds(case, frame)[0]]
    maybe = [frame for frame in frames if disabled_bounds(case, frame)[1]]
    rules.append((prefix + "DROP_DISABLED", "ge", len(surely)))
    rules.append((prefix + "DROP_DISABLED", "le", len(maybe)))
    for verdict in ("GOOD",) + VERDICTS:
        if verdict in ("DISABLED", "NO_ROOM"):
            continue
        name = prefix + ("ACCEPTED" if verdict == "GOOD" else "DROP_" + verdict)
        every = [frame for frame in frames if expect.verdicts[frame.index] == verdict]
        rules.append((name, "le", len(every)))
        rules.append((name, "ge", len([frame for frame in every if frame not in maybe])))
    rules.append((prefix + "DROP_NO_ROOM", "eq", 0))

    # Packets of good frames that were surely read, against every good frame
    good = [frame for frame in frames if expect.verdicts[frame.index] == "GOOD"]
    packets = [split(frame_payload(frame.data)) for frame in good]
    read = [split(frame_payload(frame.data)) for frame in good if frame.phase == case.phase]
    for name, test in (("HEARTBEATS", lambda packet: packet.kind == "heartbeat" and not packet.malformed),
                       ("END_PACKETS", lambda packet: packet.kind == "end" and not packet.malformed),
                       ("MALFORMED", lambda packet: packet.malformed)):
        rules.append((prefix + name, "le", sum(map(test, packets))))
        rules.append((prefix + name, "ge", sum(map(test, read))))
    return rules


def end_numbers(case, timeline):
    """End numbers that the first end of session on line A or B can set: its s, or H before it if higher.

    Only frame ends are known here, not the cycle a packet reaches the arbiter.
    A packet of the other line is placed before or after the end only when its
    frame and read are ORDER_MARGIN cycles clear of the end's, and never while
    the egress can be held.
    """
    firsts = {}
    for event in timeline:
        if event.kind == "end":
            firsts.setdefault(event.source, event)
    if not firsts:
        return set()
    earliest = min(event.cycle for event in firsts.values())
    loose = case.backpressure or case.egress[0] != "ready"

    # Answers of a replaying server reach the venue's last number
    replayed = None
    if case.recovery_enable and case.timers()[2] > 0 and case.server["mode"] == "replay" and case.messages:
        replayed = max(case.messages) + 1

    numbers = set()
    for end in firsts.values():
        if end.cycle > earliest + ORDER_MARGIN + end.beats:
            continue
        sure = end.seq
        maybe = [] if replayed is None else [replayed]
        for event in timeline:
            if event.source == end.source:
                if event.position < end.position:
                    sure = max(sure, event.top)
            elif event.kind == "end":
                continue
            elif not loose and event.cycle + event.beats + ORDER_MARGIN <= end.cycle:
                sure = max(sure, event.top)
            elif loose or event.cycle < end.cycle + end.beats + ORDER_MARGIN:
                maybe.append(event.top)
        numbers.add(sure)
        numbers.update(top for top in maybe if top > sure)
    return numbers


def expect_case(case):
    expect = judge_frames(case)
    reveal = {}
    first_events = []
    timeline = []

    # Events of lines A and B in the order they end
    for source in (INPUT_A, INPUT_B):
        events = sorted(expect.packets[source], key=lambda item: item[0].cycle)
        for frame, packet in events:
            end_cycle = frame.cycle + frame.beats
            if packet.kind == "messages" and not packet.messages:
                continue
            first_events.append((end_cycle, packet.seq, source))
            top = packet.seq + len(packet.messages) if packet.kind == "messages" else packet.seq
            if packet.kind == "messages" or not packet.malformed:
                event = LineEvent(source, len(timeline), end_cycle, frame.beats, packet.kind, packet.seq, top)
                timeline.append(event)
            reveal.setdefault(top, end_cycle)
            for offset, data in enumerate(packet.messages):
                seq = packet.seq + offset
                expect.carried.setdefault(seq, []).append(Carried(seq, data, source, frame.index, end_cycle))

    # Start
    if case.start_seq:
        expect.starts = {case.start_seq}
    elif first_events:
        first_events.sort()
        earliest = first_events[0][0]
        firsts = [next(event for event in first_events if event[2] == source)
                  for source in (INPUT_A, INPUT_B) if any(event[2] == source for event in first_events)]
        expect.starts = {seq for cycle, seq, _ in firsts if cycle <= earliest + ORDER_MARGIN}
    start = min(expect.starts) if expect.starts else 0

    # End, and the numbers that the highest possible end number leaves below it
    expect.end_numbers = end_numbers(case, timeline)
    if expect.end_numbers:
        expect.end_number = min(expect.end_numbers)
        expect.done_at = expect.end_number
        end = max(expect.end_numbers)
    else:
        end = case.done_at
        expect.done_at = end

    # Outcome of every number
    ab_wait, _, retry_limit = case.timers()
    requests = case.recovery_enable and retry_limit > 0 and case.request_ready[0] != "never"
    recover = requests and case.server["mode"] in ("prompt", "partial", "replay")
    maybe_recover = requests and case.server["mode"] not in ("never", "after_loss")
    line_numbers = sorted(expect.carried)
    highest_line = line_numbers[-1] if line_numbers else start
    first_line = line_numbers[0] if line_numbers else start
    numbers = range(start, end if end is not None else highest_line + 1) if line_numbers or end is not None else ()

    # Earliest cycle at which a number above each top was known, for the late test
    tops = sorted(reveal)
    earliest = [0] * len(tops)
    running = 1 << 62
    for position in range(len(tops) - 1, -1, -1):
        running = min(running, reveal[tops[position]])
        earliest[position] = running
    for seq in numbers:
        copies = expect.carried.get(seq, [])
        if copies:
            first = min(copy.cycle for copy in copies)
            position = bisect.bisect_right(tops, seq)
            revealed = earliest[position] if position < len(tops) else first
            late = (first - revealed) * case.time_step > ab_wait // 2

            # A message half a window or more beyond, seen first, can force this
            # number lost, and so can the first message after NO_ROOM drops
            position = bisect.bisect_right(tops, seq + HALF_WINDOW)
            forced = position < len(tops) and earliest[position] < first or case.backpressure
            if forced:
                outcome = "E"
            elif not late and not case.backpressure:
                outcome = "D"
            elif recover and not case.server_late_risk:
                outcome = "D"
            else:
                outcome = "E"
        else:
            outcome = "D" if recover and not case.server_late_risk else "E" if maybe_recover else "L"
            if case.start_seq and seq < first_line - HALF_WINDOW + 1:
                outcome = "L"
            if outcome != "L" and highest_line >= seq + HALF_WINDOW:
                outcome = "E" if maybe_recover else "L"
        if any(first_lost <= seq < stop_lost for first_lost, stop_lost in case.forced_lost):
            outcome = "L"
        if len(expect.starts) > 1 and seq < max(expect.starts) or case.disable_at is not None:
            outcome = "E"
        expect.outcome[seq] = outcome
        sources = {copy.source for copy in copies}
        if maybe_recover:
            sources.add(INPUT_RECOVERY)
        expect.sources[seq] = sources
    expect.counters = expected_counters(case, expect)
    return expect


def loss_after_write(case):
    """Earliest and latest cycle of the first gap beat, counted from the write that lets a stall's timers run out.

    The stall has outlasted the new AB_WAIT when the write lands, and timer
    values take effect at the next comparison after they are written, so the
    terms of the stall bound run from the write instead of the stall's start.
    Only the REQUEST_TIMEOUT periods are certain to pass before the loss.
    """
    _, request_timeout, retry_limit = case.timers()
    requests = case.recovery_enable and retry_limit > 0
    periods = (retry_limit + 1) * request_timeout if requests else 0
    decisions = retry_limit + 2 if requests else 1
    earliest = -(-periods // case.time_step)
    latest = earliest + DECISION_CYCLES * decisions + LATE_START_CYCLES + DRAIN_CYCLES + len(INPUTS) \
        + GAP_BEAT_CYCLES
    return earliest, latest


def expected_counters(case, expect):
    """Counter rules as (name, operator, value); the checker adds the rules that need the trace."""
    rules = []
    for source in (INPUT_A, INPUT_B):
        prefix = INPUTS[source] + "_"
        frames = [frame for frame in case.frames if frame.source == source]

        # A reset clears the counters, and the frame running through it is counted nowhere
        if case.split == "reset":
            frames = [frame for frame in frames if frame.phase == case.phase]
        verdicts = [expect.verdicts[frame.index] for frame in frames]
        rules.append((prefix + "FRAMES", "eq", len(frames)))

        # Frames near a disable may end as DISABLED, so only their number is fixed
        if case.disable_at is not None:
            continue
        if case.split == "enable":
            rules += enable_split_counters(case, expect, source, frames)
            continue
        good = verdicts.count("GOOD")
        if case.backpressure:
            rules.append((prefix + "ACCEPTED+" + prefix + "DROP_NO_ROOM", "eq", good))
        else:
            rules.append((prefix + "ACCEPTED", "eq", good))
            rules.append((prefix + "DROP_NO_ROOM", "eq", 0))
        for verdict in VERDICTS:
            if verdict != "NO_ROOM":
                rules.append((prefix + "DROP_" + verdict, "eq", verdicts.count(verdict)))
        packets = [packet for _, packet in expect.packets[source]]
        if not case.backpressure:
            # A malformed packet skipped whole is not read, so it counts as skipped instead
            malformed = sum(packet.malformed for packet in packets)
            rules.append((prefix + "MALFORMED", "le", malformed))
            rules.append((prefix + "MALFORMED+" + prefix + "SKIPPED", "ge", malformed))
            rules.append((prefix + "END_PACKETS", "eq",
                          sum(packet.kind == "end" and not packet.malformed for packet in packets)))
            rules.append((prefix + "HEARTBEATS", "eq",
                          sum(packet.kind == "heartbeat" and not packet.malformed for packet in packets)))
            parsed = sum(len(packet.messages) for packet in packets if packet.kind == "messages")
            rules.append((prefix + "MESSAGES+" + prefix + "DUPLICATES", "le", parsed))
            rules.append((prefix + "PARSED", "eq", parsed))
    if case.clean:
        for name in ("GAPS_OPENED", "GAPS_FILLED", "REQUESTS", "REPEATS", "RECOVERED", "LOST", "FORCED"):
            rules.append((name, "eq", 0))

    rules += case.extra_rules

    # Every loss behind a request port that never takes a frame follows RETRY_LIMIT withdrawn requests
    holes = any(outcome == "L" for outcome in expect.outcome.values())
    if case.request_ready[0] == "never" and case.recovery_enable and holes:
        rules.append(("REPEATS", "ge", case.timers()[2]))
        rules.append(("REQUESTS", "eq", 0))
    return rules


def write_expect(path, case, expect, generator):
    with open(path, "w") as handle:
        handle.write(f"# Generated by {generator} for case {case.name}, seed {case.seed}\n")
        handle.write("STARTS " + " ".join(f"{seq:x}" for seq in sorted(expect.starts)) + "\n")
        if expect.end_numbers:
            handle.write("END_NUMBER " + " ".join(f"{seq:x}" for seq in sorted(expect.end_numbers)) + "\n")
        if expect.done_at is not None:
            handle.write(f"DONE_AT {expect.done_at:x}\n")
        handle.write(f"TIME_STEP {case.time_step}\n")
        handle.write(f"MAX_REQUEST {case.max_request}\n")
        handle.write(f"BACKPRESSURE {int(case.backpressure)}\n")
        retry_limit = case.timers()[2]
        handle.write(f"RECOVERY {int(case.recovery_enable and retry_limit > 0)}\n")
        handle.write(f"REQUEST_READY {case.request_ready[0]}\n")
        handle.write(f"RETRY_LIMIT {retry_limit}\n")
        if case.loss_after_write is not None:
            earliest, latest = loss_after_write(case)
            handle.write(f"LOSS_AFTER_WRITE {case.loss_after_write:x} {earliest} {latest}\n")
        if case.server_late_risk:
            handle.write("LATE_RISK 1\n")
        server = case.server
        handle.write(f"SERVER {server['mode']} {server['delay']} {server['per_packet']} {server['fraction']}\n")
        if case.disable_at is not None:
            handle.write(f"RESTART {case.disable_at}\n")
        if case.split is not None:
            handle.write(f"SPLIT {case.split}\n")
            handle.write(f"PHASES {case.phase + 1}\n")
        if case.latency_goal is not None:
            handle.write(f"LATENCY_GOAL {case.latency_goal}\n")
        if case.backlog_release is not None:
            handle.write(f"BACKLOG {case.backlog_release}\n")
        if case.throughput:
            handle.write("THROUGHPUT 1\n")
        # In order with the egress ready, every message goes straight to the drain
        peak = case.window_peak
        if peak is None and case.clean and case.egress[0] == "ready" and case.split is None:
            peak = (0, 0)
        if peak is not None:
            handle.write(f"WINDOW_PEAK_RANGE {peak[0]} {peak[1]}\n")
        if not case.status_check:
            handle.write("NO_STATUS_CHECK 1\n")
        for key, value in case.flags.items():
            handle.write(f"{key} {value}\n")
        for seq in sorted(expect.outcome):
            handle.write(f"OUTCOME {seq:x} {expect.outcome[seq]} "
                         + "".join(str(source) for source in sorted(expect.sources[seq])) + "\n")
        for seq in sorted(expect.carried):
            for copy in expect.carried[seq]:
                handle.write(f"CARRY {seq:x} {copy.source} {copy.frame}\n")
        for frame, verdict in zip(case.frames, expect.verdicts):
            handle.write(f"VERDICT {frame.index} {frame.source} {verdict} {frame.phase}\n")
        for name, operator, value in expect.counters:
            handle.write(f"RULE {name} {operator} {value}\n")


def write_stimulus(path, case, generator):
    """The testbench's case file."""
    with open(path, "w") as handle:
        handle.write(f"# Generated by {generator} for case {case.name}, seed {case.seed}\n")
        handle.write(f"TIME_STEP {case.time_step}\n")
        handle.write(f"TIME_START {case.time_start:x}\n")
        handle.write(f"WATCHDOG {case.watchdog}\n")
        handle.write(f"SETTLE {case.settle}\n")
        if case.end_number is not None:
            handle.write(f"DONE_END {case.end_beats}\n")
        elif case.done_at is not None:
            handle.write(f"DONE_AT {case.done_at:x}\n")
        if case.done_script:
            handle.write("DONE_SCRIPT 1\n")
        if case.backlog_release is not None:
            handle.write(f"BACKLOG {case.backlog_release}\n")
        if case.latency_goal is not None:
            handle.write(f"LATENCY_GOAL {case.latency_goal}\n")
        handle.write("EGRESS %s %d %d\n" % case.egress)
        handle.write("REQUEST_READY %s %d %d\n" % case.request_ready)
        server = case.server
        handle.write(f"SERVER {server['mode']} {server['delay']} {server['per_packet']} {server['fraction']}\n")
        if case.server_impair:
            handle.write(f"SERVER_IMPAIR {case.server_impair}\n")
        for seq, cycle in case.aligns:
            handle.write(f"ALIGN {seq:x} {cycle}\n")
        network = case.networks[INPUT_RECOVERY]
        template = case.template
        handle.write(f"SERVER_NET {network.destination_mac:x} {network.source_mac:x} "
                     f"{template.destination_address:x} {network.destination_address:x} "
                     f"{template.destination_port:x} {network.destination_port:x}\n")
        handle.write(f"SESSION {int.from_bytes(case.session, 'big'):x}\n")
        handle.write(f"TEMPLATE {template.destination_mac:x} {template.source_mac:x} {template.source_address:x} "
                     f"{template.destination_address:x} {template.source_port:x} {template.destination_port:x} "
                     f"{case.type_of_service:x} {case.time_to_live:x}\n")
        handle.write(f"MAX_REQUEST {case.max_request:x}\n")
        if case.setup:
            for address, data in case.register_writes():
                handle.write(f"WRITE {address:x} {data:x} 0\n")
        for cycle, address, data, response in case.timed_writes:
            handle.write(f"AT {cycle} {address:x} {data:x} {response}\n")
        for cycle, kind, arguments, tag in case.ops:
            words = " ".join(f"{argument:x}" for argument in arguments + [0] * (5 - len(arguments)))
            handle.write(f"OP {cycle} {kind} {words} {tag}\n")
        for seq in sorted(case.messages):
            data = case.messages[seq]
            handle.write(f"MSG {seq:x} {len(data)} {int.from_bytes(data[::-1], 'big'):x}\n")
        for frame in case.frames:
            start = frame.cycle if frame.trigger is None else frame.delay
            trigger = "" if frame.trigger is None else f" {frame.trigger}"
            handle.write(f"FRAME {frame.source} {start} {int(frame.tuser)} {len(frame.data)} "
                         f"{int(not frame.keep_ok)} {frame.phase}{trigger}\n")
            for offset in range(0, len(frame.data), 8):
                word = frame.data[offset:offset + 8]
                handle.write(f"D {int.from_bytes(word, 'little'):x}\n")
        for source in range(3):
            for name in INPUT_COUNTERS:
                handle.write(f"COUNTER {INPUTS[source]}_{name} {input_counter_address(source, name):x}\n")
        for name in FEED_COUNTERS:
            handle.write(f"COUNTER {name} {feed_counter_address(name):x}\n")
        for name, address in READBACK:
            handle.write(f"REGISTER {name} {address:x}\n")
        handle.write("END\n")
