# Reference model self-test

import io
import os
import subprocess
import sys
import tempfile
import unittest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import check  # noqa: E402
import gen  # noqa: E402
import gz_model as gz  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))


def quote(bid_price, bid_size, ask_price, ask_size, time=0):
    return gz.Quote(bid_price, bid_size, ask_price, ask_size, time)


def row(**quotes):
    values = [None] * gz.NUM_VENUES
    for name, value in quotes.items():
        values[int(name[1:])] = value
    return values


class RecordLayout(unittest.TestCase):
    def test_fields(self):
        value = gz.encode_record(5, 0x1122334455667788, 100, 104, 7, 9, clear=True)
        self.assertEqual(value & 0xFFFFFFFF, 5)
        self.assertEqual(value >> 32 & (1 << 64) - 1, 0x1122334455667788)
        self.assertEqual(value >> 96 & 0xFFFFFFFF, 100)
        self.assertEqual(value >> 128 & 0xFFFFFFFF, 104)
        self.assertEqual(value >> 160 & 0xFFFFFF, 7)
        self.assertEqual(value >> 192 & 0xFFFFFF, 9)
        self.assertEqual(value >> 224 & 3, 1)
        self.assertEqual(gz.decode_record(value | gz.RESERVED_RECORD_BITS),
                         gz.Record(5, 0x1122334455667788, 100, 104, 7, 9, True, False))


class Validation(unittest.TestCase):
    def setUp(self):
        self.venue = gz.VenueIngress(0)

    def check(self, sequence, symbol=1, bid=10, ask=11, clear=False, heartbeat=False):
        record = gz.decode_record(gz.encode_record(symbol, sequence, bid, ask, 1, 1, clear, heartbeat))
        return self.venue.validate(record, gz.NUM_SYMBOLS)

    def test_order_of_checks(self):
        self.assertEqual(self.check(10), ("valid", False))
        self.assertEqual(self.check(10), ("reject", False))
        self.assertEqual(self.check(9), ("reject", False))
        self.assertEqual(self.check(5, heartbeat=True), ("heartbeat", False))
        self.assertEqual(self.check(11), ("valid", False))
        # Ahead, then rejected for its symbol, still moves the expected number
        self.assertEqual(self.check(20, symbol=gz.NUM_SYMBOLS), ("reject", True))
        self.assertTrue(self.venue.sequence_gap)
        self.assertEqual(self.venue.expected, 21)
        self.assertEqual(self.check(21, bid=11, ask=11), ("reject", False))
        self.assertEqual(self.check(22, bid=12, ask=11, clear=True), ("valid", False))

    def test_first_record_and_resync(self):
        self.assertEqual(self.check(500, heartbeat=True), ("heartbeat", False))
        self.assertIsNone(self.venue.expected)
        self.assertEqual(self.check(100), ("valid", False))
        self.venue.resync = True
        self.assertEqual(self.check(3), ("valid", False))
        self.assertEqual(self.venue.expected, 4)


class Selection(unittest.TestCase):
    def test_nbbo_price_then_size_time_rank(self):
        rank = list(range(gz.NUM_VENUES))
        quotes = row(v1=quote(100, 10, 105, 10, 5), v2=quote(100, 20, 105, 10, 6),
                     v3=quote(99, 90, 104, 5, 1))
        result = gz.select_nbbo(quotes, 0xFFFF, gz.TIE_SIZE_TIME_RANK, rank)
        self.assertEqual(result, gz.NbboResult(1, 100, 20, 2, 1, 104, 5, 3))
        result = gz.select_nbbo(quotes, 0xFFFF, gz.TIE_TIME_RANK, rank)
        self.assertEqual(result, gz.NbboResult(1, 100, 10, 1, 1, 104, 5, 3))

    def test_full_tie_goes_by_rank_then_venue(self):
        rank = [15 - v for v in range(gz.NUM_VENUES)]
        quotes = row(v4=quote(100, 10, 105, 10, 7), v9=quote(100, 10, 105, 10, 7),
                     v12=quote(100, 10, 105, 10, 7))
        for tie in (gz.TIE_SIZE_TIME_RANK, gz.TIE_TIME_RANK):
            result = gz.select_nbbo(quotes, 0xFFFF, tie, rank)
            self.assertEqual((result.bid_venue, result.ask_venue), (12, 12))
        rank[4] = rank[12] = 0
        result = gz.select_nbbo(quotes, 0xFFFF, gz.TIE_TIME_RANK, rank)
        self.assertEqual(result.bid_venue, 4)

    def test_mask_and_empty_side(self):
        quotes = row(v1=quote(100, 10, 105, 0), v2=quote(101, 10, 106, 10))
        result = gz.select_nbbo(quotes, 0xFFFF & ~(1 << 2), 0, list(range(16)))
        self.assertEqual(result, gz.NbboResult(1, 100, 10, 1, 0, 0, 0, 0))

    def test_locked_and_crossed(self):
        locked = gz.NbboResult(1, 100, 1, 1, 1, 100, 1, 2)
        crossed = gz.NbboResult(1, 101, 1, 1, 1, 100, 1, 2)
        self.assertEqual(gz.market_flags("nbbo", locked), 0x7)
        self.assertEqual(gz.market_flags("nbbo", crossed), 0xB)

    def test_montage_levels(self):
        quotes = row(v1=quote(100, 10, 105, 1), v4=quote(100, 20, 106, 2), v7=quote(99, 30, 105, 3),
                     v9=quote(100, 99, 104, 9))
        bids, asks = gz.select_montage(quotes, 0xFFFF & ~(1 << 9))
        self.assertEqual(bids[0], (100, 30, (1 << 1) | (1 << 4)))
        self.assertEqual(bids[1], (99, 30, 1 << 7))
        self.assertEqual(bids[2], gz.EMPTY_LEVEL)
        self.assertEqual(asks[0], (105, 4, (1 << 1) | (1 << 7)))
        self.assertEqual(asks[1], (106, 2, 1 << 4))

    def test_montage_keeps_five_levels(self):
        quotes = [quote(100 - v, 1, 200 + v, 1) for v in range(gz.NUM_VENUES)]
        bids, asks = gz.select_montage(quotes, 0xFFFF)
        self.assertEqual([level[0] for level in bids], [100, 99, 98, 97, 96])
        self.assertEqual([level[0] for level in asks], [200, 201, 202, 203, 204])


class BeatLayout(unittest.TestCase):
    def test_nbbo_beat(self):
        result = gz.NbboResult(1, 10_000, 100, 3, 1, 10_004, 200, 3)
        value = gz.encode_beat("nbbo", 0, 0, 5, 3, gz.FLAG_LIVE, 1_000_040, result)
        self.assertEqual(gz.beat_hex("nbbo", value),
                         "42680000c8000064000027140000271000013333000500000000000000000000")
        self.assertEqual(gz.decode_beat("nbbo", value).result, result)

    def test_montage_beat(self):
        bids = ((100, 30, 0x12),) + (gz.EMPTY_LEVEL,) * 4
        asks = ((105, 4, 0x82),) + (gz.EMPTY_LEVEL,) * 4
        value = gz.encode_beat("montage", 7, 2, 9, 4, gz.FLAG_LIVE | gz.FLAG_GAP, 1234, (bids, asks))
        self.assertEqual(value >> 100 & 0xFF, 0x53)
        self.assertEqual(value >> 128 & (1 << 64) - 1, 1234)
        self.assertEqual(value >> 192 & (1 << 76) - 1, 0x12 << 60 | 30 << 32 | 100)
        self.assertEqual(value >> 572 & (1 << 76) - 1, 0x82 << 60 | 4 << 32 | 105)
        beat = gz.decode_beat("montage", value)
        self.assertEqual((beat.sequence, beat.epoch, beat.symbol, beat.cause), (7, 2, 9, 4))
        self.assertEqual(beat.result, (bids, asks))


class BlockModel(unittest.TestCase):
    def run_block(self, events, build="nbbo"):
        block = gz.Block(build)
        block.run([gz.Event(*e) for e in events], gz.TimeLine(1000, 2))
        return block, [gz.decode_beat(build, value) for value in block.beats]

    def test_suppression_and_gap(self):
        same = gz.encode_record(5, 1, 100, 104, 10, 10)
        block, beats = self.run_block([
            ("BEAT", 10, (1, same)),
            ("BEAT", 20, (1, gz.encode_record(5, 2, 100, 104, 10, 10))),
            ("BEAT", 30, (1, gz.encode_record(5, 4, 100, 104, 10, 10))),
            ("BEAT", 40, (1, gz.encode_record(5, 5, 100, 104, 10, 11)))])
        self.assertEqual([b.sequence for b in beats], [0, 1, 2])
        self.assertEqual([b.flags & gz.FLAG_GAP for b in beats], [0, gz.FLAG_GAP, 0])
        self.assertEqual(block.read(gz.REG_GAP)[0], 2)
        self.assertEqual(block.read(gz.REG_OUT_SEQ_LO)[0], 3)

    def test_commit_refusal(self):
        block, _ = self.run_block([
            ("WRITE", 0, (gz.SHADOW_BASE + gz.CFG_SHARE, 15, 0xF, False)),
            ("WRITE", 1, (gz.REG_COMMIT, 1, 0xF, False))])
        self.assertEqual(block.read(gz.REG_EPOCH)[0], 0)
        self.assertEqual(block.read(gz.REG_STATUS)[0], gz.STATUS_INIT_DONE | gz.STATUS_COMMIT_ERROR)
        block.write(2, gz.SHADOW_BASE + gz.CFG_SHARE, 14)
        block.write(3, gz.SHADOW_BASE + gz.CFG_CREDIT + 8, 17)
        block.write(4, gz.REG_COMMIT, 1)
        self.assertEqual(block.read(gz.REG_EPOCH)[0], 0)
        block.write(5, gz.SHADOW_BASE + gz.CFG_CREDIT + 8, 16)
        block.write(6, gz.REG_COMMIT_ERROR, 1)
        block.write(7, gz.REG_COMMIT, 1)
        self.assertEqual(block.read(gz.REG_EPOCH)[0], 1)
        self.assertEqual(block.read(gz.ACTIVE_BASE + gz.CFG_CREDIT + 8)[0], 16)
        self.assertEqual(block.read(gz.REG_COMMIT_ERROR)[0], 0)

    def test_registers(self):
        block = gz.Block("montage")
        self.assertEqual(block.read(gz.REG_BUILD)[0], 0x20001001)
        self.assertEqual(block.read(0x40C), (0, gz.SLVERR))
        self.assertEqual(block.write(0, gz.REG_ID, 1), gz.SLVERR)
        self.assertEqual(block.write(0, gz.ACTIVE_BASE, 1), gz.SLVERR)
        self.assertEqual(block.read(gz.SHADOW_BASE + gz.CFG_RANK + 4 * 7)[0], 7)
        block.write(0, gz.SHADOW_BASE + gz.CFG_STALE, 0xAABBCCDD, 0x5)
        self.assertEqual(block.read(gz.SHADOW_BASE + gz.CFG_STALE)[0], 0x00BB00DD)

    def test_counter_clear_strobe(self):
        block, _ = self.run_block([("BEAT", 10, (2, gz.encode_record(5, 1, 100, 104, 10, 10)))])
        counter = gz.COUNTER_BASE + 2 * gz.COUNTER_STRIDE
        block.write(20, gz.REG_COUNTER_CLEAR, 0x4, 0x2)
        self.assertEqual(block.read(counter)[0], 1)
        block.write(21, gz.REG_COUNTER_CLEAR, 0x4)
        self.assertEqual(block.read(counter)[0], 0)

    def test_held_storage(self):
        arrivals = [(20 * k, 5) for k in range(60)]
        limits = [32] * gz.NUM_VENUES
        self.assertEqual(gz.held_storage(arrivals, limits)[0][5], 48)
        limits[5] = 0
        self.assertEqual(gz.held_storage(arrivals, limits)[1][5], 44)


def fabricate(directory, corrupt=None):
    """Write an observed.txt in stamp order from the model, as a conforming block would."""
    with open(os.path.join(directory, "stim.txt")) as handle:
        segments = gz.split_segments(*gz.parse_stim(handle.read()))
    fabricate_segments(directory, segments, corrupt=None if corrupt is None else (0, corrupt))


def write_case(directory, case, extra=""):
    """Write a hand-built case and return its parsed stimulus."""
    stim = gen.stim_text(case)
    with open(os.path.join(directory, "stim.txt"), "w") as handle:
        handle.write(stim)
    with open(os.path.join(directory, "expect.txt"), "w") as handle:
        handle.write(gen.expect_text(case, "rules", directory) + extra)
    return gz.parse_stim(stim)


class CheckerOnModelTraces(unittest.TestCase):
    def generate(self, directory, case, build):
        subprocess.run([sys.executable, os.path.join(HERE, "gen.py"), "--case", case, "--build", build,
                        "--out", directory], check=True, stdout=subprocess.DEVNULL)

    def check(self, directory):
        return subprocess.run([sys.executable, os.path.join(HERE, "check.py"), directory],
                              stdout=subprocess.PIPE, text=True)

    def test_pass_then_fail_on_a_wrong_beat(self):
        for case, build in (("random_within_shares", "nbbo"), ("random_within_shares", "montage"),
                            ("throughput_one_symbol_20k", "nbbo")):
            with self.subTest(case=case, build=build), tempfile.TemporaryDirectory() as directory:
                self.generate(directory, case, build)
                fabricate(directory)
                result = self.check(directory)
                self.assertEqual(result.returncode, 0, result.stdout)
                fabricate(directory, corrupt=37)
                result = self.check(directory)
                self.assertEqual(result.returncode, 1, result.stdout)
                self.assertIn("beat 37", result.stdout)

    def reorder(self, directory, same_venue):
        """Swap one adjacent pair of beats, keeping the sequence numbers in place."""
        path = os.path.join(directory, "observed.txt")
        with open(path) as handle:
            lines = handle.read().splitlines()
        egress = [k for k, line in enumerate(lines) if line.startswith("EGRESS")]
        beats = [gz.decode_beat("nbbo", int(lines[k].split()[2], 16)) for k in egress]
        pairs = ((i, i + 1) for i in range(len(beats) - 1)) if not same_venue else \
            ((i, j) for i in range(len(beats)) for j in range(i + 1, min(i + 64, len(beats))))
        first, second = next((egress[i], egress[j]) for i, j in pairs
                             if beats[i].symbol != beats[j].symbol
                             and (beats[i].cause == beats[j].cause) == same_venue)
        values = [int(lines[k].split()[2], 16) for k in (first, second)]
        sequence_mask = (1 << 64) - 1
        swapped = [values[1] & ~sequence_mask | values[0] & sequence_mask,
                   values[0] & ~sequence_mask | values[1] & sequence_mask]
        for k, value in zip((first, second), swapped):
            lines[k] = "EGRESS %s %s" % (lines[k].split()[1], gz.beat_hex("nbbo", value))
        with open(path, "w") as handle:
            handle.write("\n".join(lines) + "\n")

    def test_rules_accept_free_order(self):
        with tempfile.TemporaryDirectory() as directory:
            self.generate(directory, "throughput_random_20k", "nbbo")
            fabricate(directory)
            self.reorder(directory, same_venue=False)
            result = self.check(directory)
            self.assertEqual(result.returncode, 0, result.stdout)
            fabricate(directory)
            self.reorder(directory, same_venue=True)
            result = self.check(directory)
            self.assertEqual(result.returncode, 1, result.stdout)

    def test_sweep_after_halt(self):
        with tempfile.TemporaryDirectory() as directory:
            case = gen.Case("halt_sweep", "nbbo", 1, gz.NUM_SYMBOLS)
            for symbol in range(5):
                case.update(10 + symbol, 3, symbol, 100, 1, 104, 1)
                case.update(20 + symbol, 4, symbol, 99, 1, 105, 1)
            case.write(500, gz.REG_HALT, 1 << 3)
            case.read_counters(600)
            case.end(700)
            write_case(directory, case, "CHECK FINAL\n")
            fabricate(directory)
            result = self.check(directory)
            self.assertEqual(result.returncode, 0, result.stdout)
            # A sweep beat that still shows the halted venue must fail
            path = os.path.join(directory, "observed.txt")
            with open(path) as handle:
                lines = handle.read().splitlines()
            last = max(k for k, line in enumerate(lines) if line.startswith("EGRESS"))
            value = int(lines[last].split()[2], 16)
            value = value & ~(0xF << 100) | 3 << 100
            lines[last] = "EGRESS %s %s" % (lines[last].split()[1], gz.beat_hex("nbbo", value))
            with open(path, "w") as handle:
                handle.write("\n".join(lines) + "\n")
            result = self.check(directory)
            self.assertEqual(result.returncode, 1, result.stdout)

    def test_reset_segments(self):
        with tempfile.TemporaryDirectory() as directory:
            case = gen.Case("reset_segments", "nbbo", 1, gz.NUM_SYMBOLS)
            for venue in range(4):
                for k in range(5):
                    case.update(20 + 30 * k + venue, venue, 10 + k, 10_000 + venue, 10, 10_010 + k, 10)
            case.reset(400, 3)
            case.sequence = [1] * gz.NUM_VENUES
            for venue in range(4):
                for k in range(5):
                    case.update(30 * k + venue, venue, 10 + k, 10_005 - venue, 10, 10_020, 10)
            case.read_counters(300)
            case.checks += ["CONFORMING ffff", "EXACT", "FINAL"]
            case.end(400)
            events, timeline = write_case(directory, case)
            segments = gz.split_segments(events, timeline)
            self.assertEqual(len(segments), 2)
            self.assertEqual(segments[1][1].at(0), timeline.at(399))
            self.assertEqual(segments[1][1].at(10), timeline.at(399) + 20)

            # Lose the last beats of the first segment, as a reset does
            fabricate_segments(directory, segments, lost=3)
            result = self.check(directory)
            self.assertEqual(result.returncode, 0, result.stdout)
            self.assertIn("exact: ", result.stdout)
            fabricate_segments(directory, segments, lost=3, corrupt=(1, 4))
            result = self.check(directory)
            self.assertEqual(result.returncode, 1, result.stdout)
            self.assertIn("exact: beat 4", result.stdout)

    def test_every_entry_publishes(self):
        with tempfile.TemporaryDirectory() as directory:
            case = gen.Case("every", "nbbo", 1, gz.NUM_SYMBOLS)
            for k in range(40):
                case.update(20 + 25 * k, k % 3, 100 + k % 7, 10_000 + k, 10, 10_100 + k, 10)
            case.read_counters(1200)
            case.checks.append("EVERY 0007")
            case.end(1300)
            segments = gz.split_segments(*write_case(directory, case))
            fabricate_segments(directory, segments)
            result = self.check(directory)
            self.assertEqual(result.returncode, 0, result.stdout)
            # A stored record that never publishes must fail although its symbol moves on
            fabricate_segments(directory, segments, remove=10)
            result = self.check(directory)
            self.assertEqual(result.returncode, 1, result.stdout)
            self.assertIn("entries without a beat but DROPPED is 0", result.stdout)


class CreditBound(unittest.TestCase):
    """The shadow's credit bound on traces in stamp order, one beat a cycle from 20 cycles after accept."""

    def shadow(self, directory, case, waiting=True):
        segments = gz.split_segments(*write_case(directory, case))
        fabricate_segments(directory, segments)
        checker = check.Checker(check.Run(directory).segments[-1], check.Report())
        checker.check()
        shadow = check.Shadow(checker)
        if not waiting:
            shadow.waiting_bound = lambda bounds, *_: [False] * len(bounds.accept)
        return shadow

    def held_case(self):
        # Queue 28 older entries of venues 2 and 3 ahead of venue 1, which sends at its share
        case = gen.Case("credit_bound", "nbbo", 1, gz.NUM_SYMBOLS)
        share = {venue: 0 for venue in range(gz.NUM_VENUES)}
        share.update({1: 64, 2: 16, 3: 16, 5: 64})
        case.configure(0, share=share, credit_max={1: 1, 2: 16, 3: 16, 5: 1})
        for k in range(14):
            for venue in (2, 3):
                gen.own_update(case, 186 + k, venue, k)
        for k in range(16):
            gen.own_update(case, 200 + 4 * k, 1, k)
        return case

    def test_waiting_entries_keep_their_credit(self):
        with tempfile.TemporaryDirectory() as directory:
            case = self.held_case()
            case.read_counters(600)
            case.end(700)
            self.assertTrue(all(self.shadow(directory, case).venue(1).credit))
            # The bound without the releasable entries must lose credit while the beats wait
            self.assertFalse(all(self.shadow(directory, case, waiting=False).venue(1).credit))

    def test_burst_past_the_cap_is_not_credit(self):
        with tempfile.TemporaryDirectory() as directory:
            case = self.held_case()
            for k in range(3):
                gen.own_update(case, 300 + k, 5, k)
            case.read_counters(600)
            case.end(700)
            self.assertEqual(self.shadow(directory, case).venue(5).credit, [True, False, False])

    def test_commit_with_waiting_entries(self):
        # Lower venue 6's CREDIT_MAX from 4 to 1 while its four entries can still wait for release. The
        # cap then leaves one credit beside the releasable entries, so the fourth token can be a spare token.
        with tempfile.TemporaryDirectory() as directory:
            case = gen.Case("credit_bound_commit", "nbbo", 1, gz.NUM_SYMBOLS)
            case.configure(0, share={venue: 16 if venue == 6 else 0 for venue in range(gz.NUM_VENUES)},
                           credit_max={6: 4})
            for k in range(4):
                gen.own_update(case, 400 + k, 6, k)
            case.configure(402, credit_max={6: 1})
            case.read_counters(600)
            case.end(700)
            credit = self.shadow(directory, case).venue(6).credit
            self.assertTrue(credit[0])
            self.assertFalse(credit[3])


def fabricate_segments(directory, segments, lost=0, corrupt=None, remove=None):
    """Write observed.txt segment by segment, each in model order.

    lost beats are cut from the end of every segment but the last, corrupt is
    (segment, beat) and remove drops one beat of the last segment and renumbers.
    """
    with open(os.path.join(directory, "expect.txt")) as handle:
        build = "montage" if "CHECK BUILD montage" in handle.read() else "nbbo"
    out = io.StringIO()
    for number, (events, timeline) in enumerate(segments):
        block = gz.Block(build)
        block.run(events, timeline)
        out.write("INIT %d\n" % (10_000 * number))
        for event in sorted((e for e in events if e.kind == "BEAT"), key=lambda e: (e.cycle, e.args[0])):
            out.write("ACCEPT %d %d %d %064x\n" % (event.cycle, event.args[0], timeline.at(event.cycle),
                                                   event.args[1]))
        beats = list(zip(block.beats, block.beat_cycles))
        if number < len(segments) - 1 and lost:
            beats = beats[:-lost]
        if remove is not None and number == len(segments) - 1:
            del beats[remove]
            mask = (1 << 64) - 1
            beats = [(value & ~mask | k, cycle) for k, (value, cycle) in enumerate(beats)]
        egress = -1
        for k, (value, cycle) in enumerate(beats):
            egress = max(cycle + 20, egress + 1)
            if corrupt == (number, k):
                value ^= 1 << 128
            out.write("EGRESS %d %s\n" % (egress, gz.beat_hex(build, value)))
        done = 0
        for event in events:
            if event.kind == "WRITE":
                done = max(done + 1, event.cycle + 3)
                out.write("WDONE %d %03x %08x 0\n" % (done, event.args[0], event.args[1]))
        for cycle, address, data, response in block.reads:
            out.write("RDONE %d %03x %08x %d\n" % (cycle + 3, address, data, response))
    with open(os.path.join(directory, "observed.txt"), "w") as handle:
        handle.write(out.getvalue())


if __name__ == "__main__":
    unittest.main()
