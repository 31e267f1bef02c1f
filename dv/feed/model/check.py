#!/usr/bin/env python3
# Feed handler trace checker

import itertools
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import feed_model as fm  # noqa: E402

MAX_REPORTED = 20
LATENCY_GOAL = 24

# Cycles from a gap beat's event to its egress beat that the W1C race check allows
RACE_SLACK = 8


class Trace:
    def __init__(self):
        self.beats = []
        self.frame_times = {}
        self.frame_cycles = {}
        self.start_time = None
        self.requests = []
        self.answers = []
        self.impaired = []
        self.writes = []
        self.counters = {}
        self.registers = {}
        self.errors = []
        self.end = None
        self.reads = []
        self.irq_edges = []
        self.snaps = {}
        self.resets = 0
        self.reset_ports = []
        self.before_reset = []


def read_stimulus(path):
    messages = {}
    frames = []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if words[:1] == ["MSG"]:
                length = int(words[2])
                messages[int(words[1], 16)] = int(words[3], 16).to_bytes(fm.MAX_MESSAGE, "little")[:length]
            elif words[:1] == ["FRAME"]:
                frames.append((int(words[1]), int(words[2]), (int(words[4]) + 7) // 8))
    return messages, frames


def read_expect(path):
    expect = {"starts": set(), "outcome": {}, "sources": {}, "carry": {}, "verdicts": [], "rules": [],
              "ends": set(), "done_at": None, "flags": {}, "server": ("never", 0, 0, 0), "phases": {}}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            key = words[0]
            if key == "STARTS":
                expect["starts"] = {int(word, 16) for word in words[1:]}
            elif key == "END_NUMBER":
                expect["ends"] = {int(word, 16) for word in words[1:]}
            elif key == "DONE_AT":
                expect["done_at"] = int(words[1], 16)
            elif key == "OUTCOME":
                seq = int(words[1], 16)
                expect["outcome"][seq] = words[2]
                expect["sources"][seq] = {int(char) for char in words[3]} if len(words) > 3 else set()
            elif key == "CARRY":
                expect["carry"].setdefault((int(words[1], 16), int(words[2])), set()).add(int(words[3]))
            elif key == "VERDICT":
                expect["verdicts"].append((int(words[1]), int(words[2]), words[3]))
                expect["phases"][int(words[1])] = int(words[4]) if len(words) > 4 else 0
            elif key == "RULE":
                expect["rules"].append((words[1], words[2], int(words[3])))
            elif key == "SERVER":
                expect["server"] = (words[1], int(words[2]), int(words[3]), int(words[4]))
            else:
                expect["flags"][key] = " ".join(words[1:])
    return expect


def number_or_none(word):
    """Value of a hexadecimal register read, or None when it holds unknown bits."""
    try:
        return int(word, 16)
    except ValueError:
        return None


def read_observed(path):
    trace = Trace()
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            key = words[0]
            if key == "BEAT":
                trace.beats.append({"cycle": int(words[1]), "kind": int(words[2]), "source": int(words[3]),
                                    "seq": int(words[4], 16), "count": int(words[5]), "time": int(words[6], 16),
                                    "keep": int(words[7], 16), "data": int(words[8], 16),
                                    "valid": int(words[9]) if len(words) > 9 else int(words[1])})
            elif key == "FRAME_START":
                trace.frame_times[(int(words[1]), int(words[2]))] = int(words[4], 16)
                trace.frame_cycles[(int(words[1]), int(words[2]))] = int(words[3])
            elif key == "REQUEST":
                trace.requests.append((int(words[1]), int(words[2], 16), int(words[3])))
            elif key == "ANSWER":
                trace.answers.append((int(words[1]), int(words[2]), int(words[3], 16), int(words[4])))
            elif key == "IMPAIRED":
                trace.impaired.append((int(words[1]), words[2]))
            elif key == "REQUEST_SEEN":
                pass
            elif key == "WRITE":
                trace.writes.append((int(words[1]), int(words[2], 16), int(words[3], 16), number_or_none(words[4]),
                                     int(words[5]) if len(words) > 5 else int(words[1])))
            elif key == "READ":
                trace.reads.append((int(words[1]), int(words[2], 16), number_or_none(words[3]),
                                    number_or_none(words[4]), words[5]))
            elif key == "SNAP":
                trace.snaps.setdefault(words[1], {})[words[2]] = number_or_none(words[3])
            elif key == "RESET_PORTS":
                trace.reset_ports.append({"cycle": int(words[1]), "valid": words[2], "ready": words[3],
                                          "kind": number_or_none(words[4]), "seq": number_or_none(words[5]),
                                          "request_valid": words[6], "request_ready": words[7]})
            elif key == "RESET":
                # What went before a reset is judged by the testbench alone
                trace.resets += 1
                trace.before_reset.append(trace.beats)
                trace.beats = []
                trace.requests = []
                trace.answers = []
                trace.impaired = []
                trace.writes = []
                trace.reads = []
            elif key == "IRQ":
                pass
            elif key == "IRQ_EDGE":
                trace.irq_edges.append((int(words[1]), words[2]))
            elif key == "COUNTER":
                trace.counters[words[1]] = number_or_none(words[2])
            elif key == "REGISTER":
                trace.registers[words[1]] = number_or_none(words[2])
            elif key == "ERROR":
                trace.errors.append(line.strip())
            elif key == "END":
                trace.end = words[2] if len(words) > 2 else "unknown"
            elif key == "START":
                trace.start_time = int(words[2], 16)
            elif key == "NOTE":
                pass
            else:
                raise SystemExit(f"{path}:{number}: line not understood: {line.strip()}")
    return trace


class Checker:
    def __init__(self, directory):
        self.directory = directory
        self.messages, self.frames = read_stimulus(os.path.join(directory, "stim.txt"))
        self.expect = read_expect(os.path.join(directory, "expect.txt"))
        self.trace = read_observed(os.path.join(directory, "observed.txt"))
        self.failures = []
        self.restarted = False

    def fail(self, text):
        self.failures.append(text)

    def run(self):
        trace = self.trace
        for error in trace.errors:
            self.fail(f"testbench: {error}")
        if trace.end != "done":
            self.fail(f"run did not finish: {trace.end or 'no END line'}")
        if self.trace.snaps.get("before"):
            self.check_clear()
            self.trace.counters = self.trace.snaps["before"]
        self.report_resets()
        self.check_after_reset()
        self.check_whole_answers()
        self.check_beats()
        self.check_loss_after_write()
        self.check_requests()
        self.check_counters()
        self.check_reads()
        self.measure_latency()
        self.measure_rates()
        return not self.failures

    # Latency of the first message that each line frame delivers, from the
    # frame's last beat to the cycle its beat is first valid, less one cycle for
    # each beat that left the egress in between
    def measure_latency(self):
        self.latency = None
        self.latency_mean = None
        ends = {}
        for (source, index), cycle in self.trace.frame_cycles.items():
            if source != fm.INPUT_RECOVERY:
                ends[(source, self.trace.frame_times[(source, index)])] = cycle + self.frames[index][2] - 1
        beat_cycles = [beat["cycle"] for beat in self.trace.beats]
        samples = []
        worst_at = None
        for position, beat in enumerate(self.trace.beats):
            end = ends.pop((beat["source"], beat["time"]), None)
            if beat["kind"] != fm.KIND_MESSAGE or end is None:
                continue
            ahead = 0
            while ahead < position and beat_cycles[position - 1 - ahead] > end:
                ahead += 1
            samples.append(beat["valid"] - end - ahead)
            if samples[-1] == max(samples):
                worst_at = (beat["seq"], end, beat["valid"], ahead)
        if not samples:
            return
        self.latency = max(samples)
        self.latency_mean = sum(samples) / len(samples)
        goal = self.expect["flags"].get("LATENCY_GOAL")
        if goal is not None and self.latency > int(goal):
            seq, end, valid, ahead = worst_at
            self.fail(f"latency {self.latency} cycles over the goal of {goal}: message {seq}, frame's last beat at "
                      f"cycle {end}, beat valid at cycle {valid}, {ahead} beats ahead")
        if goal is not None and len(samples) < 20:
            self.fail(f"only {len(samples)} frames measured for latency")

    # Egress rate over the run, and over a backlog from its release
    def measure_rates(self):
        messages = [beat["cycle"] for beat in self.trace.beats if beat["kind"] == fm.KIND_MESSAGE]
        self.rate = len(messages) / (messages[-1] - messages[0] + 1) if messages else None
        self.backlog_rate = None
        release = self.expect["flags"].get("BACKLOG")
        if release is None:
            return
        backlog = [beat["cycle"] for beat in self.trace.beats if beat["cycle"] >= int(release)]
        if not backlog:
            self.fail("no beat left after the backlog's release")
            return
        span = backlog[-1] - backlog[0] + 1
        self.backlog_rate = len(backlog) / span
        if span != len(backlog):
            self.fail(f"backlog of {len(backlog)} beats took {span} cycles from its first beat, "
                      f"{span - len(backlog)} cycles without a beat")
        if backlog[0] > int(release) + 4:
            self.fail(f"first beat {backlog[0] - int(release)} cycles after the egress became ready")

    # Where each reset landed: the beat offered in the cycle before it, and the last beats taken before it
    def report_resets(self):
        for ports, beats in zip(self.trace.reset_ports, self.trace.before_reset):
            kinds = {fm.KIND_MESSAGE: "message", fm.KIND_GAP: "gap", fm.KIND_END: "end"}
            offered = "nothing"
            if ports["valid"] == "1":
                offered = f"{kinds.get(ports['kind'], ports['kind'])} {ports['seq']} " \
                          + ("taken" if ports["ready"] == "1" else "held")
            last = {name: max((beat["valid"] for beat in beats if beat["kind"] == kind), default=None)
                    for kind, name in kinds.items()}
            print(f"reset after run cycle {ports['cycle']}: egress offered {offered}, request port "
                  f"valid {ports['request_valid']} ready {ports['request_ready']}; {len(beats)} beats before it, "
                  "last first valid by kind: " + ", ".join(f"{name} {cycle}" for name, cycle in last.items()))

    # Counters read after a reset and before any new frame are all zero
    def check_after_reset(self):
        snap = self.trace.snaps.get("after_reset")
        if snap is None:
            if "AFTER_RESET" in self.expect["flags"]:
                self.fail("counters after the reset were not read")
            return
        left = [f"{name} {value}" for name, value in snap.items() if value != 0]
        if left:
            self.fail("counters not zero after the reset: " + ", ".join(left[:8])
                      + (f" and {len(left) - 8} more" if len(left) > 8 else ""))

    # Ranges that the server must have answered with one frame each, so that
    # an answer repeats the layout of the venue's packet
    def check_whole_answers(self):
        wanted = self.expect["flags"].get("WHOLE_ANSWERS")
        if wanted is None:
            return
        answered = {(first, count) for _, _, first, count in self.trace.answers}
        ranges = [tuple(int(part, 16) for part in word.split(":")) for word in wanted.split()]
        missing = [f"{first}+{count}" for first, count in ranges if (first, count) not in answered]
        print(f"whole answers: {len(ranges) - len(missing)} of {len(ranges)} lost packets answered as one frame")
        if missing:
            self.fail(f"{len(missing)} lost packets not answered as one frame of their own range: "
                      + ", ".join(missing[:6]))

    # COUNTER_CLEAR with its strobe low changes nothing, and with it high clears every counter
    def check_clear(self):
        before = self.trace.snaps["before"]
        for tag, expected in (("kept", before), ("cleared", {name: 0 for name in before})):
            snap = self.trace.snaps.get(tag)
            if snap is None:
                self.fail(f"counter read {tag} missing")
                continue
            wrong = [f"{name} {snap[name]} (expected {expected[name]})" for name in before
                     if snap.get(name) != expected[name]]
            if wrong:
                self.fail(f"counters after COUNTER_CLEAR ({tag}): " + ", ".join(wrong[:6])
                          + (f" and {len(wrong) - 6} more" if len(wrong) > 6 else ""))

    # A W1C of LINE_A_DOWN in the cycle of a new line-down event. The event's
    # cycle follows from the first event's irq edge and the second frame's end,
    # and the W1C's from the irq edge that a lone W1C made earlier.
    def check_line_race(self, data):
        first, second, timeout = (int(word) for word in self.expect["flags"]["LINE_RACE"].split())
        ends = [self.trace.frame_cycles.get((fm.INPUT_A, index), 0) + self.frames[index][2] - 1
                for index in (first, second)]
        clears = [write[4] + 1 for write in self.trace.writes if write[1] == fm.INTERRUPT_STATUS and write[2] & 1]
        rises = [cycle for cycle, value in self.trace.irq_edges if value == "1"]
        if len(clears) != 2 or not rises:
            self.fail(f"line_race: {len(clears)} W1C writes and {len(rises)} irq rises in the trace")
            return
        falls = [cycle for cycle, value in self.trace.irq_edges if value == "0" and cycle > clears[0]]
        if not falls:
            self.fail("line_race: the first W1C did not lower irq")
            return
        delay = rises[0] - (ends[0] + timeout)
        response = falls[0] - clears[0]
        event = ends[1] + timeout + delay
        clear = clears[1] + response
        bit = data & 1
        print(f"line_race: second event seen on irq in cycle {event}, W1C seen in cycle {clear} "
              f"(offset {clear - event}), LINE_A_DOWN reads {bit}")
        if bit != (clear <= event):
            self.fail(f"LINE_A_DOWN reads {bit} with the W1C {clear - event} cycles after the event "
                      f"(expected {int(clear <= event)})")

    # A clear near a frame's end leaves that frame counted whole or not at all
    def check_clear_race(self):
        counters = self.trace.snaps.get("after_clear")
        if counters is None:
            self.fail("clear_race: counters after the clear were not read")
            return
        clears = [write[4] + 1 for write in self.trace.writes if write[1] == fm.COUNTER_CLEAR]
        index = int(self.expect["flags"]["CLEAR_RACE"])
        end = self.trace.frame_cycles.get((fm.INPUT_A, index), 0) + self.frames[index][2] - 1
        frames = counters.get("A_FRAMES")
        verdicts = sum(counters.get("A_" + name) or 0 for name in fm.INPUT_COUNTERS[1:16])
        print(f"clear_race: clear takes effect in cycle {clears[-1] if clears else None}, frame ends in cycle {end}, "
              f"A_FRAMES {frames}, A_ACCEPTED {counters.get('A_ACCEPTED')}, "
              f"A_LAST_GOOD_TIME {counters.get('A_LAST_GOOD_TIME')}")
        if frames not in (0, 1):
            self.fail(f"A_FRAMES is {frames} after a clear with one frame after it")
        if frames != verdicts:
            self.fail(f"A_FRAMES is {frames} but ACCEPTED and the drops add up to {verdicts} after the clear")

    # Script reads whose expected value needs the trace
    def check_reads(self):
        for cycle, address, data, response, tag in self.trace.reads:
            if tag == "line_race" and data is not None:
                self.check_line_race(data)
            if tag != "race_gap" or data is None:
                continue
            clears = [write for write in self.trace.writes if write[1] == fm.INTERRUPT_STATUS and write[2] & 4]
            if not clears:
                self.fail("race_gap: no W1C of GAP_LOST in the trace")
                continue
            effect = clears[-1][4] + 1
            gaps = [beat["cycle"] for beat in self.trace.beats if beat["kind"] == fm.KIND_GAP]
            if not gaps:
                self.fail("race_gap: no gap beat")
                continue
            bit = data >> 2 & 1
            print(f"race_gap: W1C takes effect in cycle {effect}, gap beats left in cycles {gaps[0]} to {gaps[-1]}, "
                  f"GAP_LOST reads {bit}")
            if gaps[-1] <= effect and bit:
                self.fail(f"GAP_LOST is set although every gap beat left by cycle {gaps[-1]} and the W1C took "
                          f"effect in cycle {effect}")
            if gaps[-1] > effect + RACE_SLACK and not bit:
                self.fail(f"GAP_LOST was cleared by a W1C in cycle {effect} although a gap beat left in cycle "
                          f"{gaps[-1]}")

    # The first gap beat follows the timer write that lets the stall's timers
    # run out, within the cycles that the model allows for the values written
    def check_loss_after_write(self):
        window = self.expect["flags"].get("LOSS_AFTER_WRITE")
        if window is None:
            return
        address, earliest, latest = window.split()
        address = int(address, 16)
        earliest, latest = int(earliest), int(latest)
        writes = [write for write in self.trace.writes if write[1] == address and write[3] == fm.OKAY]
        gaps = [beat for beat in self.trace.beats if beat["kind"] == fm.KIND_GAP]
        if not writes or not gaps:
            self.fail(f"loss_after_write: {len(writes)} writes of {address:#05x} and {len(gaps)} gap beats "
                      "in the trace")
            return
        effect = writes[-1][4] + 1
        delay = gaps[0]["valid"] - effect
        print(f"loss_after_write: write of {address:#05x} takes effect in cycle {effect}, first gap beat valid in "
              f"cycle {gaps[0]['valid']}, {delay} cycles later ({earliest} to {latest} allowed)")
        if not earliest <= delay <= latest:
            self.fail(f"first gap beat {delay} cycles after the write of {address:#05x}, expected {earliest} to "
                      f"{latest}")

    # Egress trace, split where a disable and enable restarted the feed
    def check_beats(self):
        if self.expect["flags"].get("SPLIT") != "enable":
            self.check_segment(self.trace.beats)
            return
        segments = [[]]
        for beat in self.trace.beats:
            if segments[-1]:
                last = segments[-1][-1]
                if last["kind"] == fm.KIND_END or beat["seq"] != last["seq"] + last["count"]:
                    segments.append([])
            segments[-1].append(beat)
        phases = int(self.expect["flags"].get("PHASES", 1))
        print(f"egress trace in {len(segments)} runs of contiguous beats for {phases} phases")
        if len(segments) > phases:
            starts = [segment[0]["seq"] for segment in segments]
            self.fail(f"{len(segments)} runs of contiguous beats (starting at {starts[:6]}) for {phases} phases")
        for segment in segments[:-1]:
            for index, beat in enumerate(segment):
                where = f"earlier run, beat {index} (cycle {beat['cycle']}, seq {beat['seq']})"
                if beat["kind"] == fm.KIND_MESSAGE:
                    content = self.messages.get(beat["seq"])
                    data = beat["data"].to_bytes(fm.MAX_MESSAGE, "little")
                    if content is None or data[:len(content)] != content or beat["keep"] != (1 << len(content)) - 1:
                        self.fail(f"{where}: message data or keep differs from the venue's")
        self.check_segment(segments[-1])
        self.check_fifo_leaves()

    # Beats in the egress FIFO at a disable still leave
    def check_fifo_leaves(self):
        window = self.expect["flags"].get("FIFO_LEAVES")
        if window is None:
            return
        disable, enable = (int(word) for word in window.split())
        writes = [write for write in self.trace.writes if write[1] == fm.CONTROL]
        if len(writes) < 2:
            self.fail("FIFO_LEAVES: the disable and enable writes are not in the trace")
            return
        first, last = writes[-2][4] + 1, writes[-1][4] + 1
        left = [beat for beat in self.trace.beats if first < beat["cycle"] <= last]
        print(f"{len(left)} beats left the egress between the disable (cycle {first}) and the enable (cycle {last})")
        if not 1 <= len(left) <= fm.EGRESS_DEPTH + 2:
            self.fail(f"{len(left)} beats left the egress while disabled, expected the FIFO's content "
                      f"(1 to {fm.EGRESS_DEPTH + 2})")

    def check_segment(self, beats):
        expect = self.expect
        restart = "RESTART" in expect["flags"]
        expected = None
        delivered = set()
        lost = set()
        ended_at = None
        for index, beat in enumerate(beats):
            where = f"beat {index} (cycle {beat['cycle']}, seq {beat['seq']})"
            if expected is None:
                if expect["starts"] and beat["seq"] not in expect["starts"] and not restart:
                    self.fail(f"{where}: first sequence not one of the possible starts "
                              f"{sorted(expect['starts'])}")
            elif beat["seq"] != expected:
                if restart and index > 0 and beats[index - 1]["kind"] != fm.KIND_END and not self.restarted:
                    self.restarted = True
                else:
                    self.fail(f"{where}: sequence not contiguous, expected {expected}")
            expected = beat["seq"] + beat["count"]
            if beat["kind"] == fm.KIND_MESSAGE:
                self.check_message(where, beat)
                delivered.add(beat["seq"])
            elif beat["kind"] == fm.KIND_GAP:
                self.check_formed_time(where, beat)
                if not 1 <= beat["count"] <= fm.MAX_GAP:
                    self.fail(f"{where}: gap count {beat['count']}")
                if beat["keep"] or beat["data"] or beat["source"] != fm.SOURCE_NONE:
                    self.fail(f"{where}: gap beat with data, keep or a source")
                lost.update(range(beat["seq"], beat["seq"] + beat["count"]))
            elif beat["kind"] == fm.KIND_END:
                self.check_formed_time(where, beat)
                if beat["count"] != 0 or beat["keep"] or beat["data"] or beat["source"] != fm.SOURCE_NONE:
                    self.fail(f"{where}: end-of-session beat with a count, data or a source")
                if expect["ends"] and not restart:
                    if beat["seq"] in expect["ends"]:
                        ended_at = beat["seq"]
                    else:
                        expected_ends = " or ".join(str(seq) for seq in sorted(expect["ends"]))
                        self.fail(f"{where}: end number, expected {expected_ends}")
                if index != len(beats) - 1:
                    self.fail(f"{where}: beats after the end of session")
            else:
                self.fail(f"{where}: kind {beat['kind']}")

        # Completion
        if expect["ends"] and not restart and (not beats or beats[-1]["kind"] != fm.KIND_END):
            self.fail("no end-of-session beat")
        if expect["done_at"] is not None and (expected is None or expected < expect["done_at"]):
            self.fail(f"egress stopped at {expected}, expected to reach {expect['done_at']}")

        # Outcomes the model requires, below the end number that was sent
        wrong = []
        for seq, outcome in sorted(expect["outcome"].items()):
            if restart or ended_at is not None and seq >= ended_at:
                break
            if outcome == "D" and seq not in delivered:
                wrong.append(f"{seq} must be delivered but " + ("is inside a gap" if seq in lost else "is missing"))
            elif outcome == "L" and seq not in lost:
                wrong.append(f"{seq} must be declared lost but " + ("was delivered" if seq in delivered
                                                                    else "is missing"))
        for text in wrong[:MAX_REPORTED]:
            self.fail(text)
        if len(wrong) > MAX_REPORTED:
            self.fail(f"{len(wrong) - MAX_REPORTED} more numbers with the wrong outcome")
        self.delivered = delivered
        self.lost = lost

    def check_formed_time(self, where, beat):
        """A gap or end beat carries time_ns of a cycle after the enable and no later than its own."""
        if self.trace.start_time is None:
            return
        step = int(self.expect["flags"].get("TIME_STEP", 1))
        latest = self.trace.start_time + (beat["cycle"] + 1) * step
        if not self.trace.start_time <= beat["time"] <= latest:
            self.fail(f"{where}: time {beat['time']} outside {self.trace.start_time} to {latest}")

    def check_message(self, where, beat):
        seq = beat["seq"]
        content = self.messages.get(seq)
        if content is None:
            self.fail(f"{where}: message number that the venue never sent")
            return
        if beat["count"] != 1:
            self.fail(f"{where}: message count {beat['count']}")
        if beat["keep"] != (1 << len(content)) - 1:
            self.fail(f"{where}: keep {beat['keep']:x} for a {len(content)}-byte message")
        data = beat["data"].to_bytes(fm.MAX_MESSAGE, "little")
        if data[:len(content)] != content:
            self.fail(f"{where}: data {data[:len(content)].hex()} expected {content.hex()}")
        if any(data[len(content):]):
            self.fail(f"{where}: bytes beyond the message are not zero")
        allowed = self.expect["sources"].get(seq)
        if allowed is not None and beat["source"] not in allowed and "RESTART" not in self.expect["flags"]:
            self.fail(f"{where}: source {beat['source']} did not offer this number (offered by {sorted(allowed)})")

        # Receive time of a frame that carried the number
        if beat["source"] in (fm.INPUT_A, fm.INPUT_B):
            frames = self.expect["carry"].get((seq, beat["source"]), set())
            times = {self.trace.frame_times.get((beat["source"], frame)) for frame in frames}
        else:
            times = {time for cycle, frame, first, count in self.trace.answers if first <= seq < first + count
                     for time in [self.trace.frame_times.get((fm.INPUT_RECOVERY, frame))]}
        if beat["time"] not in times:
            self.fail(f"{where}: time {beat['time']} is not the receive time of a frame that carried it")

    # Request frames
    def check_requests(self):
        limit = int(self.expect["flags"].get("MAX_REQUEST", fm.WINDOW))

        # Answers of the testbench's server against the model's, request by request
        mode, delay, per_packet, fraction = self.expect["server"]
        server = {"mode": mode, "delay": delay, "per_packet": per_packet, "fraction": fraction}
        expected = [answer for _, first, count in self.trace.requests
                    for answer in fm.server_answers(first, count, server, self.messages)]
        observed = [(first, count) for _, _, first, count in self.trace.answers]
        held = mode == "after_loss"
        if observed != (expected[:len(observed)] if held else expected):
            self.fail(f"server answers {observed[:4]} differ from the model's {expected[:4]}")
        for cycle, first, count in self.trace.requests:
            if not 1 <= count <= limit:
                self.fail(f"request at cycle {cycle}: count {count} outside 1 to {limit}")
        if self.trace.requests and self.expect["flags"].get("RECOVERY") == "0":
            self.fail(f"{len(self.trace.requests)} requests sent with recovery off")

    # Counters
    def value(self, name):
        total = 0
        for part in name.split("+"):
            if part == "A_PARSED" or part == "B_PARSED":
                continue
            if part not in self.trace.counters:
                self.fail(f"counter {part} was not read")
                return None
            if self.trace.counters[part] is None:
                self.fail(f"counter {part} read unknown bits")
                return None
            total += self.trace.counters[part]
        return total

    def rule(self, name, operator, value, measured):
        if measured is None:
            return
        if operator == "eq" and measured != value or operator == "le" and measured > value \
                or operator == "ge" and measured < value:
            self.fail(f"counter {name} is {measured}, expected {operator} {value}")

    def check_counters(self):
        if not self.trace.counters:
            return
        if "CLEAR_RACE" in self.expect["flags"]:
            self.check_clear_race()
            return
        beats = self.trace.beats
        flags = self.expect["flags"]
        restart = "RESTART" in flags or flags.get("SPLIT") == "enable"
        messages = [beat for beat in beats if beat["kind"] == fm.KIND_MESSAGE]
        gaps = [beat for beat in beats if beat["kind"] == fm.KIND_GAP]
        parsed = {}
        for name, operator, value in self.expect["rules"]:
            if name.endswith("_PARSED"):
                parsed[name[0]] = value
                continue
            self.rule(name, operator, value, self.value(name))

        # Frame sums
        for source, prefix in enumerate(fm.INPUTS):
            frames = self.value(prefix + "_FRAMES")
            drops = self.value("+".join(prefix + "_" + name for name in fm.INPUT_COUNTERS[1:16]))
            self.rule(prefix + "_FRAMES", "eq", drops, frames)

        # Message counts against the trace
        self.rule("DELIVERED", "eq", len(messages), self.value("DELIVERED"))
        self.rule("LOST", "eq", sum(beat["count"] for beat in gaps), self.value("LOST"))
        self.rule("FORCED", "le", len(gaps), self.value("FORCED"))
        self.rule("GAPS_FILLED", "le", self.value("GAPS_OPENED"), self.value("GAPS_FILLED"))
        if gaps:
            self.rule("GAPS_OPENED", "ge", 1, self.value("GAPS_OPENED"))
        self.rule("REQUESTS", "eq", len(self.trace.requests), self.value("REQUESTS"))
        # A disable discards what the window holds, so a restarted run can take more than it delivers
        operator = "ge" if flags.get("SPLIT") == "enable" else "eq"
        if "RESTART" not in flags:
            for source, prefix in enumerate(fm.INPUTS):
                taken = sum(beat["source"] == source for beat in messages)
                self.rule(prefix + "_MESSAGES", operator, taken, self.value(prefix + "_MESSAGES"))
            self.rule("RECOVERED", operator, sum(beat["source"] == fm.INPUT_RECOVERY for beat in messages),
                      self.value("RECOVERED"))
        self.more_counter_rules(restart, gaps)
        for prefix, total in parsed.items():
            skipped = self.value(prefix + "_SKIPPED")
            offered = self.value(f"{prefix}_MESSAGES+{prefix}_DUPLICATES")
            if skipped == 0:
                self.rule(f"{prefix}_MESSAGES+{prefix}_DUPLICATES", "eq", total, offered)

        # Recovery input carries the server's answers, their impaired copies and the case's own frames
        answers = len(self.trace.answers)
        own = self.own_recovery_frames()
        self.rule("R_FRAMES", "eq", answers + len(self.trace.impaired) + len(own), self.value("R_FRAMES"))
        drops = {name: 0 for name in ("DROP_MAC_ERROR", "DROP_LENGTH", "DROP_VERSION", "DROP_HEADER_CHECKSUM",
                                      "DROP_FRAGMENT", "DROP_PROTOCOL", "DROP_ADDRESS", "DROP_PORT",
                                      "DROP_UDP_LENGTH", "DROP_UDP_CHECKSUM", "DROP_SHORT", "DROP_SESSION")}
        for _, kind in self.trace.impaired:
            name = "DROP_" + kind.replace("IMPAIR_", "")
            if name not in drops:
                self.fail(f"impaired answer of an unknown kind {kind}")
                continue
            drops[name] += 1
        for verdict in own.values():
            if "DROP_" + verdict in drops:
                drops["DROP_" + verdict] += 1
        if not own:
            drops.update({"HEARTBEATS": 0, "END_PACKETS": 0, "MALFORMED": 0})
        for name, count in drops.items():
            self.rule("R_" + name, "eq", count, self.value("R_" + name))

        # Receive time of each line's last good frame
        if "BACKPRESSURE" in self.expect["flags"] and self.expect["flags"]["BACKPRESSURE"] == "0" and not restart:
            final = int(flags.get("PHASES", 1)) - 1
            for source in (fm.INPUT_A, fm.INPUT_B):
                good = [index for index, frame_source, verdict in self.expect["verdicts"]
                        if frame_source == source and verdict == "GOOD" and self.expect["phases"][index] == final]
                if good:
                    last = max(good, key=lambda index: (self.trace.frame_cycles.get((source, index), -1), index))
                    time = self.trace.frame_times.get((source, last))
                    self.rule(fm.INPUTS[source] + "_LAST_GOOD_TIME", "eq", time,
                              self.value(fm.INPUTS[source] + "_LAST_GOOD_TIME"))

        # Script cases check their own status and register reads
        if "NO_STATUS_CHECK" in flags:
            return

        # Interrupt status and status
        status = self.trace.registers.get("INTERRUPT_STATUS")
        if status is None:
            self.fail("INTERRUPT_STATUS was not read or held unknown bits")
        else:
            if bool(status >> 2 & 1) != bool(gaps):
                self.fail(f"INTERRUPT_STATUS.GAP_LOST is {status >> 2 & 1} with {len(gaps)} gap beats")
            ended = bool(beats) and beats[-1]["kind"] == fm.KIND_END
            if bool(status >> 3 & 1) != ended:
                self.fail(f"INTERRUPT_STATUS.END_OF_SESSION is {status >> 3 & 1}")
            if status >> 4 & 1:
                self.fail("INTERRUPT_STATUS.REFUSED_WRITE set with no refused write")

        # Read-write registers keep the last value written to them
        written = {}
        for _, address, data, response, _ in self.trace.writes:
            if response == 0:
                written[address] = data
        for name, address in fm.READBACK:
            if name in ("STATUS", "INTERRUPT_STATUS") or address not in written:
                continue
            value = self.trace.registers.get(name)
            if value != written[address]:
                self.fail(f"{name} reads {value if value is None else hex(value)}, "
                          f"last written {written[address]:#x}")

        # Status of a finished session
        status = self.trace.registers.get("STATUS")
        if status is not None and not restart:
            ended = bool(beats) and beats[-1]["kind"] == fm.KIND_END
            if bool(status >> 2 & 1) != ended:
                self.fail(f"STATUS.ENDED is {status >> 2 & 1}")
            if not status & 1 or (beats and not status >> 1 & 1):
                self.fail(f"STATUS {status:#x} does not show the feed enabled and started")


    def own_recovery_frames(self):
        """Verdicts of the case's own recovery frames in the last phase, by frame index."""
        final = int(self.expect["flags"].get("PHASES", 1)) - 1
        return {index: verdict for index, source, verdict in self.expect["verdicts"]
                if source == fm.INPUT_RECOVERY and self.expect["phases"][index] == final}

    def more_counter_rules(self, restart, gaps):
        flags = self.expect["flags"]
        backpressure = flags.get("BACKPRESSURE") == "1"

        # Requests and recovery
        if flags.get("RECOVERY") == "0":
            for name in ("REQUESTS", "REPEATS", "RECOVERED"):
                self.rule(name, "eq", 0, self.value(name))
        if self.expect["server"][0] == "never":
            self.rule("RECOVERED", "eq", 0, self.value("RECOVERED"))

        # With the request port ready, a server that never answers makes every
        # timed loss follow one request and RETRY_LIMIT repeats, and one that
        # answers in full at once leaves nothing to repeat
        ready = flags.get("REQUEST_READY") == "ready" and flags.get("RECOVERY") == "1"
        server = self.expect["server"][0]
        if ready and not restart and not backpressure and self.value("FORCED") == 0:
            retries = int(flags.get("RETRY_LIMIT", 0))
            losses = len(gaps)
            if server == "never":
                self.rule("REPEATS", "eq", retries * losses, self.value("REPEATS"))
                self.rule("REQUESTS", "eq", (retries + 1) * losses, self.value("REQUESTS"))
            elif server == "prompt" and "LATE_RISK" not in flags:
                self.rule("REPEATS", "eq", 0, self.value("REPEATS"))

        # Every loss ends a stall, and so does every fill from a line. A loss
        # longer than the count field leaves as several beats but moves E once.
        losses = sum(1 for index, beat in enumerate(gaps)
                     if index == 0 or gaps[index - 1]["count"] != fm.MAX_GAP
                     or gaps[index - 1]["seq"] + fm.MAX_GAP != beat["seq"])
        filled = self.value("GAPS_FILLED")
        opened = self.value("GAPS_OPENED")
        recovered = self.value("RECOVERED")
        if not restart and None not in (filled, opened, recovered):
            self.rule("GAPS_OPENED", "ge", filled + losses, opened)
            self.rule("GAPS_OPENED", "le", filled + losses + recovered + 1, opened)

        # Window peak
        peak = self.trace.registers.get("WINDOW_PEAK")
        if peak is None:
            self.fail("WINDOW_PEAK was not read or held unknown bits")
        else:
            self.rule("WINDOW_PEAK", "le", fm.WINDOW, peak)
            if "WINDOW_PEAK_RANGE" in flags:
                low, high = (int(word) for word in flags["WINDOW_PEAK_RANGE"].split())
                self.rule("WINDOW_PEAK", "ge", low, peak)
                self.rule("WINDOW_PEAK", "le", high, peak)

        # Skipped packets of each line are whole packets that together make up
        # the messages that were parsed but neither taken nor duplicates
        if not restart and not backpressure:
            sizes = {}
            for (seq, source), frames in self.expect["carry"].items():
                for frame in frames:
                    sizes[(source, frame)] = sizes.get((source, frame), 0) + 1
            for source in (fm.INPUT_A, fm.INPUT_B):
                prefix = fm.INPUTS[source]
                packets = sorted(count for (line, _), count in sizes.items() if line == source)
                parsed = sum(packets)
                offered = self.value(f"{prefix}_MESSAGES+{prefix}_DUPLICATES")
                skipped = self.value(f"{prefix}_SKIPPED")
                others = self.value(f"{prefix}_HEARTBEATS+{prefix}_END_PACKETS+{prefix}_MALFORMED")
                if None in (offered, skipped, others) or offered > parsed:
                    continue
                missing = parsed - offered
                smallest = list(itertools.accumulate(packets, initial=0))
                largest = list(itertools.accumulate(reversed(packets), initial=0))
                fewest = next(count for count, total in enumerate(largest) if total >= missing)
                most = max(count for count, total in enumerate(smallest) if total <= missing)
                self.rule(f"{prefix}_SKIPPED", "ge", fewest, skipped)
                self.rule(f"{prefix}_SKIPPED", "le", most + others, skipped)

        # Recovery input
        if not restart and backpressure:
            good = [index for index, verdict in self.own_recovery_frames().items() if verdict == "GOOD"]
            self.rule("R_ACCEPTED+R_DROP_NO_ROOM", "eq", len(self.trace.answers) + len(good),
                      self.value("R_ACCEPTED+R_DROP_NO_ROOM"))
        if not restart and not backpressure:
            answers = self.trace.answers
            own = self.own_recovery_frames()
            good = [index for index, verdict in own.items() if verdict == "GOOD"]
            self.rule("R_ACCEPTED", "eq", len(answers) + len(good), self.value("R_ACCEPTED"))
            self.rule("R_DROP_DISABLED", "eq", 0, self.value("R_DROP_DISABLED"))
            self.rule("R_DROP_NO_ROOM", "eq", 0, self.value("R_DROP_NO_ROOM"))
            carried = sum(count for _, _, _, count in answers)
            offered = self.value("R_MESSAGES+R_DUPLICATES")
            skipped = self.value("R_SKIPPED")
            if own:
                # Messages of the case's own frames before the start are dropped uncounted or as duplicates
                if skipped == 0:
                    self.rule("R_MESSAGES+R_DUPLICATES", "ge", carried, offered)
            elif skipped == 0:
                self.rule("R_MESSAGES+R_DUPLICATES", "eq", carried, offered)
            else:
                self.rule("R_MESSAGES+R_DUPLICATES", "le", carried, offered)
            stored = [answer[1] for answer in answers] + good
            if stored:
                last = max(stored, key=lambda index: self.trace.frame_cycles.get((fm.INPUT_RECOVERY, index), -1))
                self.rule("R_LAST_GOOD_TIME", "eq", self.trace.frame_times.get((fm.INPUT_RECOVERY, last)),
                          self.value("R_LAST_GOOD_TIME"))
            else:
                self.rule("R_LAST_GOOD_TIME", "eq", 0, self.value("R_LAST_GOOD_TIME"))


def main():
    if len(sys.argv) != 2:
        raise SystemExit("usage: check.py TEST_FOLDER")
    checker = Checker(sys.argv[1])
    print(f"checking {sys.argv[1]}: {len(checker.trace.beats)} beats, {len(checker.trace.requests)} requests, "
          f"{len(checker.trace.answers)} answer frames", flush=True)
    passed = checker.run()
    for text in checker.failures:
        print("FAIL " + text)
    if checker.latency is not None:
        goal = int(checker.expect["flags"].get("LATENCY_GOAL", LATENCY_GOAL))
        judged = "within" if checker.latency <= goal else "over"
        conditions = "" if "LATENCY_GOAL" in checker.expect["flags"] else ", outside the goal's conditions"
        print(f"FIGURES latency_max={checker.latency} latency_mean={checker.latency_mean:.2f} "
              f"({judged} the goal of {goal} cycles{conditions})")
    if checker.rate is not None:
        print(f"FIGURES egress_rate={checker.rate:.4f} messages per cycle")
    if checker.backlog_rate is not None:
        print(f"FIGURES backlog_rate={checker.backlog_rate:.4f} beats per cycle")
    print(("PASS" if passed else "FAIL") + f" check of {sys.argv[1]} ({len(checker.failures)} failures)")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
