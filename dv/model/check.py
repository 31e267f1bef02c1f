#!/usr/bin/env python3
# Ordering rules checker and figure report

import bisect
import os
import sys
from collections import defaultdict

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gz_model as gz  # noqa: E402

ENUMERATION_LIMIT = 200_000
NO_ENTRIES = [None] * gz.NUM_VENUES


class CheckError(Exception):
    pass


class Undecided(Exception):
    pass


# Input files

def read_lines(path):
    if not os.path.exists(path):
        raise CheckError("missing file %s" % path)
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            words = raw.split("#", 1)[0].split()
            if words:
                yield number, words


def parse_response(word):
    names = {"OKAY": gz.OKAY, "SLVERR": gz.SLVERR}
    return names[word] if word in names else int(word, 0)


class Run:
    def __init__(self, directory):
        self.directory = directory
        with open(os.path.join(directory, "stim.txt")) as handle:
            self.events, self.timeline = gz.parse_stim(handle.read())
        self.mode = None
        self.checks = []
        self.baseline = None
        self.build = None
        self.num_symbols = gz.NUM_SYMBOLS
        for number, words in read_lines(os.path.join(directory, "expect.txt")):
            if words[0] == "MODE":
                self.mode = words[1]
            elif words[0] == "CHECK" and words[1] == "BUILD":
                self.build = words[2]
            elif words[0] == "CHECK" and words[1] == "SYMBOLS":
                self.num_symbols = int(words[2])
            elif words[0] == "CHECK":
                self.checks.append(words[1:])
            elif words[0] == "BASELINE":
                self.baseline = os.path.normpath(os.path.join(directory, words[1]))
            elif words[0] not in ("BEAT", "REG"):
                raise CheckError("expect.txt line %d: unknown line %s" % (number, words[0]))
        if self.mode not in ("exact", "rules"):
            raise CheckError("expect.txt has no MODE line")
        self.inits = []
        observed = []
        for number, words in read_lines(os.path.join(directory, "observed.txt")):
            try:
                kind = words[0]
                if kind == "INIT":
                    self.inits.append(int(words[1]))
                    if len(self.inits) > 1:
                        observed.append(Segment())
                    continue
                if not observed:
                    observed.append(Segment())
                segment = observed[-1]
                if kind == "ACCEPT":
                    segment.accepts.append((int(words[1]), int(words[2]), int(words[3]), int(words[4], 16)))
                elif kind == "EGRESS":
                    segment.egress.append((int(words[1]), int(words[2], 16), len(words[2])))
                elif kind in ("WDONE", "RDONE"):
                    record = (int(words[1]), int(words[2], 16), int(words[3], 16), parse_response(words[4]))
                    (segment.wdone if kind == "WDONE" else segment.rdone).append(record)
                else:
                    raise ValueError(kind)
            except (ValueError, IndexError, KeyError):
                raise CheckError("observed.txt line %d cannot be parsed: %s" % (number, " ".join(words)))
        if not observed:
            observed.append(Segment())
        stimulus = gz.split_segments(self.events, self.timeline)
        if len(stimulus) != len(observed):
            raise CheckError("stimulus has %d reset segments but observed.txt has %d"
                             % (len(stimulus), len(observed)))
        last = len(stimulus) - 1
        for index, (segment, (events, timeline)) in enumerate(zip(observed, stimulus)):
            segment.index = index
            segment.last = index == last
            segment.events = events
            segment.timeline = timeline
            segment.directory = directory
            segment.num_symbols = self.num_symbols
            segment.mode = self.mode
            segment.baseline = self.baseline
            # Figures and end-of-run checks belong to the segment that runs to the end
            segment.checks = self.checks if segment.last else []
        self.segments = observed
        egress = [beat for segment in observed for beat in segment.egress]
        if self.build is None and egress:
            self.build = "nbbo" if egress[0][2] <= 64 else "montage"
        if self.build is None:
            raise CheckError("build unknown: no CHECK BUILD line and no egress beat")
        for segment in observed:
            segment.build = self.build


class Segment:
    """Observation between one initialization and the next reset, or the end."""

    def __init__(self):
        self.accepts = []
        self.egress = []
        self.wdone = []
        self.rdone = []


# Report

class Report:
    def __init__(self):
        self.failures = []

    def fail(self, text):
        if len(self.failures) < 50:
            print("check: FAIL %s" % text)
        self.failures.append(text)

    def note(self, text):
        print("check: %s" % text)


# Stimulus against observation

def align_cycles(run, report):
    """Shift observed cycles onto the stimulus numbering."""
    stim = sorted((e.cycle, e.args[0], e.args[1]) for e in run.events if e.kind == "BEAT")
    seen = sorted((c, v, d) for c, v, _, d in run.accepts)
    if len(stim) != len(seen):
        report.fail("%d venue beats offered but %d accepted" % (len(stim), len(seen)))
    offset = seen[0][0] - stim[0][0] if stim and seen else 0
    if offset:
        report.note("observed cycles are %d ahead of the stimulus and are shifted back" % offset)
    run.accepts = [(c - offset, v, t, d) for c, v, t, d in run.accepts]
    run.egress = [(c - offset, value, width) for c, value, width in run.egress]
    run.wdone = [(c - offset,) + tuple(rest) for c, *rest in run.wdone]
    run.rdone = [(c - offset,) + tuple(rest) for c, *rest in run.rdone]
    stim_set = set(stim)
    bad = 0
    for cycle, venue, stamp, data in run.accepts:
        if (cycle, venue, data) not in stim_set:
            bad += 1
            if bad <= 5:
                report.fail("accept at cycle %d venue %d does not match the stimulus" % (cycle, venue))
        elif stamp != run.timeline.at(cycle):
            report.fail("accept at cycle %d venue %d has time %d, expected %d" % (
                cycle, venue, stamp, run.timeline.at(cycle)))
            break


# Control timeline

class Control:
    def __init__(self, run, report):
        writes = [e for e in run.events if e.kind == "WRITE"]
        if len(writes) != len(run.wdone):
            report.fail("%d writes offered but %d completed" % (len(writes), len(run.wdone)))
        self.configs = [gz.Config()]
        self.commits = []
        self.halts = []
        self.resyncs = []
        self.clears = []
        self.gap_clears = []
        shadow = gz.Config()
        for event, done in zip(writes, run.wdone):
            address, data, strb, _ = event.args
            done_cycle = done[0]
            if done[1] & 0xFFC != address & 0xFFC:
                report.fail("write completion order differs at address %03x" % address)
            address &= 0xFFC
            data &= 0xFFFFFFFF
            action = data & gz.strobe_mask(strb)
            if gz.SHADOW_BASE <= address < gz.SHADOW_BASE + 0x200:
                if shadow.locate(address - gz.SHADOW_BASE) is not None:
                    shadow.write(address - gz.SHADOW_BASE, data, strb)
            elif address == gz.REG_COMMIT and action & 1:
                if shadow.acceptable():
                    self.configs.append(shadow.copy())
                    self.commits.append((event.cycle, done_cycle))
            elif address == gz.REG_HALT:
                previous = self.halts[-1][2] if self.halts else 0
                self.halts.append((event.cycle, done_cycle, gz.apply_strobe(previous, data, strb) & 0xFFFF))
            elif address == gz.REG_RESYNC:
                self.resyncs.append((done_cycle + 1, action & 0xFFFF))
            elif address == gz.REG_COUNTER_CLEAR:
                self.clears.append((done_cycle, action & 0xFFFF))
            elif address == gz.REG_GAP:
                self.gap_clears.append((done_cycle, action & 0xFFFF))

    def timeout_at(self, cycle):
        config = self.configs[0]
        for k, (start, _) in enumerate(self.commits):
            if start <= cycle:
                config = self.configs[k + 1]
        return config.stale_timeout


# Mask phases

def mask_phases(run, control, ingress, last_cycle):
    """Return phases (start, must_by, halt, stale) in time order."""
    changes = [(start, done + 2, "halt", value) for start, done, value in control.halts]
    if any(config.stale_timeout for config in control.configs):
        refresh = [dict() for _ in range(gz.NUM_VENUES)]
        for venue in range(gz.NUM_VENUES):
            for cycle, stamp in ingress.refresh[venue]:
                refresh[venue][cycle] = stamp
        live = [run.timeline.at(0)] * gz.NUM_VENUES
        stale = 0
        for cycle in range(0, last_cycle + 1):
            now = run.timeline.at(cycle)
            timeout = control.timeout_at(cycle)
            value = 0
            for venue in range(gz.NUM_VENUES):
                if cycle in refresh[venue]:
                    live[venue] = refresh[venue][cycle]
                if timeout and now - live[venue] > timeout:
                    value |= 1 << venue
            if value != stale:
                fresh = stale & ~value
                changes.append((cycle, cycle + (16 if fresh else 4), "stale", value))
                stale = value
    changes.sort(key=lambda change: change[0])
    phases = [(-1, -1, 0, 0)]
    halt, stale = 0, 0
    for start, must_by, kind, value in changes:
        if kind == "halt":
            halt = value
        else:
            stale = value
        phases.append((start, must_by, halt, stale))
    return phases


# Consolidation against observation

def nbbo_feasible(result, candidates, mask, config):
    tie, rank = config.tie_rule, config.rank

    def bid_ok(venue, quote):
        return gz.bid_eligible(venue, quote, mask)

    def ask_ok(venue, quote):
        return gz.ask_eligible(venue, quote, mask)

    if result.bid_valid:
        b = result.bid_venue
        bid_options = [(b, q) for q in candidates[b] if bid_ok(b, q)
                       and q.bid_price == result.bid_price and q.bid_size == result.bid_size]
    else:
        bid_options = [(None, None)]
    if result.ask_valid:
        a = result.ask_venue
        ask_options = [(a, q) for q in candidates[a] if ask_ok(a, q)
                       and q.ask_price == result.ask_price and q.ask_size == result.ask_size]
    else:
        ask_options = [(None, None)]
    for b, qb in bid_options:
        bid_best = gz.bid_key(b, qb, tie, rank) if qb else None
        for a, qa in ask_options:
            if a is not None and a == b and qa != qb:
                continue
            ask_best = gz.ask_key(a, qa, tie, rank) if qa else None

            def quiet(venue, quote):
                if venue != b and bid_ok(venue, quote):
                    if bid_best is None or gz.bid_key(venue, quote, tie, rank) < bid_best:
                        return False
                if venue != a and ask_ok(venue, quote):
                    if ask_best is None or gz.ask_key(venue, quote, tie, rank) < ask_best:
                        return False
                return True

            feasible = True
            for venue in range(gz.NUM_VENUES):
                if venue == b:
                    options = [qb]
                elif venue == a:
                    options = [qa]
                else:
                    options = candidates[venue]
                if not any(quiet(venue, q) for q in options):
                    feasible = False
                    break
            if feasible:
                return True
    return False


def montage_shape_ok(levels, descending):
    filled = [level for level in levels if level[2]]
    if any(level[2] == 0 and level != gz.EMPTY_LEVEL for level in levels):
        return False
    if levels[:len(filled)] != tuple(filled):
        return False
    prices = [level[0] for level in filled]
    ordered = sorted(set(prices), reverse=descending)
    masks = 0
    for level in filled:
        if masks & level[2] or level[1] == 0:
            return False
        masks |= level[2]
    return prices == ordered


def montage_feasible(result, candidates, mask):
    bids, asks = result
    if not montage_shape_ok(bids, True) or not montage_shape_ok(asks, False):
        return False
    bid_full = all(level[2] for level in bids)
    ask_full = all(level[2] for level in asks)
    options = []
    for venue in range(gz.NUM_VENUES):
        bid_level = next((i for i, level in enumerate(bids) if level[2] >> venue & 1), None)
        ask_level = next((i for i, level in enumerate(asks) if level[2] >> venue & 1), None)
        choices = set()
        for q in candidates[venue]:
            bid_in = gz.bid_eligible(venue, q, mask)
            ask_in = gz.ask_eligible(venue, q, mask)
            if bid_level is None:
                if bid_in and not (bid_full and q.bid_price < bids[-1][0]):
                    continue
                bid_part = None
            else:
                if not bid_in or q.bid_price != bids[bid_level][0]:
                    continue
                bid_part = (bid_level, q.bid_size)
            if ask_level is None:
                if ask_in and not (ask_full and q.ask_price > asks[-1][0]):
                    continue
                ask_part = None
            else:
                if not ask_in or q.ask_price != asks[ask_level][0]:
                    continue
                ask_part = (ask_level, q.ask_size)
            choices.add((bid_part, ask_part))
        if not choices:
            return False
        options.append(sorted(choices, key=repr))
    targets = [level[1] for level in bids] + [level[1] for level in asks]
    order = sorted(range(gz.NUM_VENUES), key=lambda v: len(options[v]))
    steps = [0]

    def search(position, sums):
        steps[0] += 1
        if steps[0] > ENUMERATION_LIMIT:
            raise Undecided("montage enumeration past %d steps" % ENUMERATION_LIMIT)
        if position == len(order):
            return sums == targets
        for bid_part, ask_part in options[order[position]]:
            trial = list(sums)
            if bid_part:
                trial[bid_part[0]] += bid_part[1]
            if ask_part:
                trial[gz.LEVELS + ask_part[0]] += ask_part[1]
            if all(trial[i] <= targets[i] for i in range(len(targets))) and search(position + 1, trial):
                return True
        return False

    return search(0, [0] * len(targets))


def feasible(build, result, candidates, mask, config):
    if build == "nbbo":
        return nbbo_feasible(result, candidates, mask, config)
    return montage_feasible(result, candidates, mask)


# Storage and credit seen from the ports

RELEASE_DELAY = 3


class VenueBounds:
    """Bounds on one venue's storage and tokens, one item per stored entry."""

    def __init__(self, claimed, known):
        self.claimed = claimed
        self.known = known
        self.position = {}
        self.accept = []
        self.beat = []
        self.grant_low = []
        self.earliest = []
        self.sure = []
        self.spilled = []
        self.credit = []
        self.next_spill = []
        self.pool_start = []
        self.pool_end = []
        self.spare_count = [0]


class Shadow:
    """Decide from the ports when a venue was certainly conforming, or certainly not.

    A venue conforms while nothing is on its overflow path, no entry from the
    pool waits in its reserved queue, it holds no spare token and it releases
    only credit tokens. None of this shows at the ports, so each part is
    bounded, always towards the answer that cannot fail a correct design:

    * A grant comes before its beat. While egress is steady (TREADY high
      since a cycle in which no beat left, so the egress FIFO was empty) every
      cycle is a slot and an op reaches egress a fixed number of cycles after
      its grant, at most the run's shortest accept-to-beat latency less
      RELEASE_DELAY. A grant is no earlier than RELEASE_DELAY after accept,
      than the grant before it, or, at a steady beat, than the beat less that
      bound.
    * An entry went straight to its reserved queue for sure when fewer than
      RESERVED_DEPTH older stored entries are without a beat at its accept
      cycle and every older entry that may have spilled has its beat by then.
      Any other entry may have gone through the pool and may sit on the
      overflow path or wait in the reserved queue until its beat. A dropped
      entry counts the same for RELEASE_DELAY cycles after its accept.
    * An entry certainly spilled when RESERVED_DEPTH older stored entries are
      certainly not granted by RELEASE_DELAY cycles after its accept, or when
      the next entry of its venue is dropped while every POOL_LIMIT that can
      be active is above zero, because a drop then finds the overflow path in
      use and its newest entry there. From RELEASE_DELAY cycles after its
      accept until its grant the venue is certainly not conforming.
    * A token is released no earlier than RELEASE_DELAY after accept, nor
      before the grant of the entry RESERVED_DEPTH places ahead, and no later
      than the cycle before its beat.
    * A token is certainly a credit token when the balance is at least 256 at
      its earliest release with every earlier token paid as late as it can
      be, because a later payment always leaves a lower balance. Credit is
      earned only in steady cycles, at the lowest share that can be active.
      The cap grows by 256 for each releasable entry, so a token is also
      certainly a credit token when the balance less 256 for each releasable
      entry, charged as each entry becomes releasable, shows it (see
      waiting_bound). Either bound is enough.
    * Nothing is certain for a venue whose drops are unknown or which has a
      stored entry without a beat, unless the case claims it conforming.
    """

    def __init__(self, checker):
        self.checker = checker
        run = checker.run
        last = max([c for c, _, _ in run.egress] + [c for c, _, _, _ in run.accepts]
                   + [e.cycle for e in run.events] + [0]) + 2
        self.last = last

        # Mark cycles with TREADY certainly high, two cycles clear of any change
        changes = sorted((e.cycle, e.kind, e.args[0]) for e in run.events if e.kind in ("READY", "READYRAND"))
        level = []
        current = 1
        k = 0
        for cycle in range(last + 1):
            while k < len(changes) and changes[k][0] <= cycle:
                current = None if changes[k][1] == "READYRAND" else changes[k][2]
                k += 1
            level.append(current)
        near_change = set()
        for cycle, _, _ in changes:
            near_change.update(range(cycle - 2, cycle + 3))
        handshakes = set(c for c, _, _ in run.egress)
        self.steady = []
        settled = False
        for cycle in range(last + 1):
            high = level[cycle] == 1 and cycle not in near_change
            if not high:
                settled = False
            elif cycle not in handshakes:
                settled = True
            self.steady.append(high and settled)
        self.steady_count = [0]
        for flag in self.steady:
            self.steady_count.append(self.steady_count[-1] + flag)

        # Take the issue-to-egress delay bound from the fastest steady beat
        floor = None
        for position, (cycle, _) in enumerate(checker.beats):
            entry = checker.beat_entry[position]
            if entry is not None and self.steady[cycle] and self.steady_between(entry.cycle, cycle):
                latency = cycle - entry.cycle
                floor = latency if floor is None else min(floor, latency)
        self.latency_floor = floor
        self.delay_bound = None if floor is None else floor - RELEASE_DELAY

        self.beat_cycle = []
        for venue in range(gz.NUM_VENUES):
            cycles = [None] * len(checker.entries[venue])
            for position, k in checker.published[venue]:
                cycles[k] = checker.beats[position][0]
            self.beat_cycle.append(cycles)
        self.bounds = {}

    def steady_between(self, first, last):
        first = max(first, 0)
        if last > self.last or last < first:
            return False
        return self.steady_count[last + 1] - self.steady_count[first] == last - first + 1

    # Configuration bounds

    def config_bounds(self, venue):
        """Lowest share and credit cap that can be active in each cycle."""
        control = self.checker.control
        share = [control.configs[0].share[venue]] * (self.last + 1)
        cap = [control.configs[0].credit_max[venue]] * (self.last + 1)
        for k, (start, done) in enumerate(control.commits):
            new = control.configs[k + 1]
            for cycle in range(max(start, 0), self.last + 1):
                if cycle <= done + 2:
                    share[cycle] = min(share[cycle], new.share[venue])
                    cap[cycle] = min(cap[cycle], new.credit_max[venue])
                else:
                    share[cycle] = new.share[venue]
                    cap[cycle] = new.credit_max[venue]
        return share, cap

    # Venue bounds

    def venue(self, venue):
        if venue in self.bounds:
            return self.bounds[venue]
        checker = self.checker
        entries = checker.entries[venue]
        status = checker.status[venue]
        beats = self.beat_cycle[venue]
        known = all(state == "dropped" or (state == "stored" and beat is not None)
                    for state, beat in zip(status, beats))
        bounds = VenueBounds(bool(checker.conforming >> venue & 1), known)
        self.bounds[venue] = bounds
        if not known:
            return bounds
        stored = [entry for entry, state in zip(entries, status) if state == "stored"]
        bounds.position = {entry.index: k for k, entry in enumerate(stored)}
        accept = bounds.accept = [entry.cycle for entry in stored]
        beat = bounds.beat = [beats[entry.index] for entry in stored]
        depth = gz.RESERVED_DEPTH

        # Bound each grant and release from below
        grant_low = bounds.grant_low
        earliest = bounds.earliest
        for k in range(len(stored)):
            low = accept[k] + RELEASE_DELAY
            if self.delay_bound is not None and self.steady[beat[k]]:
                low = max(low, beat[k] - self.delay_bound)
            grant_low.append(max(low, grant_low[-1] + 1) if k else low)
            release = accept[k] + RELEASE_DELAY
            if k >= depth:
                release = max(release, grant_low[k - depth] + 1)
            earliest.append(max(release, earliest[-1]) if k else release)

        # Sort entries into straight to the reserved queue, maybe spilled and certainly spilled
        open_until = -1
        for k in range(len(stored)):
            waiting = k - bisect.bisect_right(beat, accept[k], 0, k)
            bounds.sure.append(waiting < depth and open_until <= accept[k])
            if not bounds.sure[-1]:
                open_until = max(open_until, beat[k])
            held = k - bisect.bisect_right(grant_low, accept[k] + RELEASE_DELAY, 0, k)
            bounds.spilled.append(held >= depth)

        # Mark the newest stored entry before a drop as spilled
        control = self.checker.control
        if min(config.pool_limit[venue] for config in control.configs) > 0:
            newest = None
            for entry, state in zip(entries, status):
                if state == "stored":
                    newest = bounds.position[entry.index]
                elif newest is not None:
                    bounds.spilled[newest] = True
        following = self.last + 1
        bounds.next_spill = [following] * len(stored)
        for k in range(len(stored) - 1, -1, -1):
            bounds.next_spill[k] = following
            if bounds.spilled[k]:
                following = accept[k]

        # List the stretches in which an entry may be on the overflow path or wait as a pool entry
        stretches = [(accept[k], beat[k]) for k in range(len(stored)) if not bounds.sure[k]]
        stretches += [(entry.cycle, entry.cycle + RELEASE_DELAY)
                      for entry, state in zip(entries, status) if state == "dropped"]
        stretches.sort()
        reach = -1
        for start, end in stretches:
            reach = max(reach, end)
            bounds.pool_start.append(start)
            bounds.pool_end.append(reach)

        # Bound each token's balance from below at its earliest release
        share, cap = self.config_bounds(venue)
        gain = [share[c] if self.steady[c] else 0 for c in range(self.last + 1)]
        gained = [0]
        for value in gain:
            gained.append(gained[-1] + value)
        cap_changes = [c for c in range(1, self.last + 1) if cap[c] != cap[c - 1]]
        reset_balance = 256 * gz.Config().credit_max[venue]
        latest = [b - 1 for b in beat]
        for k in range(len(stored)):
            x = min(earliest[k] - 1, self.last)

            # Release every earlier token as late as it can go, in order
            paid = defaultdict(int)
            limit = x
            for j in range(k - 1, -1, -1):
                release = max(min(latest[j], limit), earliest[j], 0)
                paid[release] += 1
                limit = release - 1

            # Step the balance from mark to mark, since it only saturates in between
            balance, cycle = reset_balance, 0
            marks = sorted(set(c for c in paid if c <= x) | set(c for c in cap_changes if c <= x))
            for mark in marks + [x + 1]:
                if mark > cycle:
                    balance = min(256 * cap[cycle], balance + gained[mark] - gained[cycle])
                    cycle = mark
                if mark <= x and mark in paid:
                    balance = min(256 * cap[mark], balance + gain[mark] - 256 * paid[mark])
                    cycle = mark + 1
            bounds.credit.append(balance >= 256)

        # Take the token as a credit token when either bound shows it
        waiting = self.waiting_bound(bounds, cap, gain, reset_balance)
        for k in range(len(stored)):
            bounds.credit[k] = bounds.credit[k] or waiting[k]
            bounds.spare_count.append(bounds.spare_count[-1] + (not bounds.credit[k]))
        return bounds

    def waiting_bound(self, bounds, cap, gain, reset_balance):
        """Return, for each stored entry, whether its token is certainly a credit token.

        Take E as the balance less 256 for every releasable entry. A release
        leaves E unchanged, so E gains the share under a cap of at least
        256 * CREDIT_MAX and loses 256 when an entry becomes releasable. Each
        entry is charged at the latest cycle it can become releasable: its
        accept plus RELEASE_DELAY when it went straight to its reserved queue,
        otherwise the cycle before its beat. With C(y) the entries charged by
        cycle y, the balance at the release y of the k-th token is at least
        E(y) + 256 * (C(y) - k), so the token is a credit token when that holds
        256 for every y from its earliest release to the cycle before its beat.
        A commit is taken to cap the balance at the new CREDIT_MAX plus the
        releasable entries, as in every other cycle.
        """
        accept, beat = bounds.accept, bounds.beat
        count = len(accept)
        charged = [min(accept[k] + RELEASE_DELAY if bounds.sure[k] else beat[k] - 1, self.last + 1)
                   for k in range(count)]

        # Step E and the charge count through every cycle
        charges = [0] * (self.last + 2)
        for cycle in charged:
            charges[cycle] += 1
        level = reset_balance - 256 * charges[0]
        total = charges[0]
        floor = [level + 256 * total]
        for cycle in range(self.last + 1):
            level = min(256 * cap[cycle], level + gain[cycle]) - 256 * charges[cycle + 1]
            total += charges[cycle + 1]
            floor.append(level + 256 * total)

        # Take the lowest value over each token's release window
        result = []
        window = []
        head = 0
        reach = -1
        for k in range(count):
            first, last = bounds.earliest[k], min(beat[k] - 1, self.last + 1)
            if last < first:
                result.append(False)
                continue
            while reach < last:
                reach += 1
                while len(window) > head and floor[window[-1]] >= floor[reach]:
                    window.pop()
                window.append(reach)
            while window[head] < first:
                head += 1
            result.append(floor[window[head]] >= 256 * (k + 1))
        return result

    def doubt(self, venue, first, last, through=None):
        """Return why the venue may not conform in some cycle of [first, last], or None.

        through limits the tokens looked at to stored entries up to that position.
        """
        bounds = self.venue(venue)
        entries = self.checker.entries[venue]
        if bounds.claimed or not entries or entries[0].cycle > last:
            return None
        if not bounds.known:
            return "its drops are unknown or a stored entry has no beat"
        k = bisect.bisect_right(bounds.pool_start, last)
        if k and bounds.pool_end[k - 1] >= first:
            return "an entry may be on the overflow path or wait from the pool"
        high = bisect.bisect_right(bounds.earliest, last)
        if through is not None:
            high = min(high, through + 1)
        low = bisect.bisect_right(bounds.beat, first)
        if low < high and bounds.spare_count[high] > bounds.spare_count[low]:
            return "a token held or released may be a spare token"
        return None

    def covered(self, venue, index):
        """Return None when the entry's venue certainly conforms from its accept to its release, else why not."""
        bounds = self.venue(venue)
        if bounds.claimed:
            return None
        if not bounds.known:
            return "its drops are unknown or a stored entry has no beat"
        k = bounds.position.get(index)
        if k is None:
            return "the entry was dropped"
        return self.doubt(venue, bounds.accept[k], bounds.beat[k] - 1, k)

    def conforming_token(self, venue, index):
        """True when the entry's token is certainly released while its venue conforms."""
        bounds = self.venue(venue)
        if bounds.claimed:
            return True
        k = bounds.position.get(index)
        return k is not None and self.doubt(venue, bounds.earliest[k], bounds.beat[k] - 1, k) is None

    def never_conforming(self, venue, index):
        """True when the venue certainly does not conform anywhere in the token's release window."""
        bounds = self.venue(venue)
        if bounds.claimed or not bounds.known:
            return False
        k = bounds.position.get(index)
        if k is None:
            return False
        return bounds.spilled[k] or bounds.next_spill[k] + RELEASE_DELAY <= bounds.earliest[k]


# Checker

class Checker:
    def __init__(self, run, report):
        self.run = run
        self.report = report
        self.build = run.build
        self.conforming = 0
        self.every = 0
        self.exact_drops = {}
        self.spans = []
        for check in run.checks:
            if check[0] == "CONFORMING":
                self.conforming = int(check[1], 16)
            if check[0] == "EVERY":
                self.every = int(check[1], 16)
            if check[0] == "DROPS":
                self.exact_drops[int(check[1])] = int(check[2])
            if check[0] == "SPAN":
                try:
                    least = int(check[4]) if len(check) > 4 else None
                    self.spans.append((int(check[1]), int(check[2]), int(check[3]), least))
                except (ValueError, IndexError):
                    raise CheckError("cannot read CHECK %s" % " ".join(check))

    def check(self):
        run, report = self.run, self.report
        align_cycles(run, report)
        self.control = Control(run, report)
        self.ingress = gz.IngressRun([(c, v, t, d) for c, v, t, d in run.accepts],
                                     self.control.resyncs, run.num_symbols)
        self.entries = self.ingress.entries
        self.decode_egress()
        self.check_epochs()
        self.match_entries()
        self.read_counters()
        self.check_drops()
        self.check_order()
        self.index_entries()
        last_cycle = max([c for c, _, _ in run.egress] + [c for c, _, _, _ in run.accepts] + [0])
        self.phases = mask_phases(run, self.control, self.ingress, last_cycle)
        self.check_results()
        self.check_suppression()
        self.figures()

    # Beats

    def decode_egress(self):
        self.beats = []
        width = gz.BEAT_BITS[self.build] // 4
        for position, (cycle, value, digits) in enumerate(self.run.egress):
            if digits > width:
                self.report.fail("egress beat %d has %d hex digits, more than %d" % (position, digits, width))
            beat = gz.decode_beat(self.build, value)
            self.beats.append((cycle, beat))
            if beat.sequence != position:
                self.report.fail("beat %d has sequence %d" % (position, beat.sequence))
            if beat.reserved:
                self.report.fail("beat %d has reserved bits set" % position)
            live = bool(beat.flags & gz.FLAG_LIVE)
            sweep = bool(beat.flags & gz.FLAG_SWEEP)
            if live == sweep:
                self.report.fail("beat %d has live %d and sweep %d" % (position, live, sweep))
            if sweep and (beat.cause or beat.stamp or beat.flags & gz.FLAG_GAP):
                self.report.fail("sweep beat %d has a cause, stamp or gap flag" % position)
            if beat.symbol >= self.run.num_symbols:
                self.report.fail("beat %d has symbol %d" % (position, beat.symbol))
            market = gz.market_flags(self.build, beat.result)
            if beat.flags & 0x0F != market:
                self.report.fail("beat %d flags %02x disagree with its prices" % (position, beat.flags))
            if self.build == "nbbo":
                r = beat.result
                if (not r.bid_valid and (r.bid_price or r.bid_size or r.bid_venue)) or \
                        (not r.ask_valid and (r.ask_price or r.ask_size or r.ask_venue)):
                    self.report.fail("beat %d has fields on an invalid side" % position)
        self.report.note("%d egress beats" % len(self.beats))

    def check_epochs(self):
        commits = self.control.commits
        previous = 0
        for position, (cycle, beat) in enumerate(self.beats):
            if beat.epoch < previous:
                self.report.fail("beat %d has epoch %d after epoch %d" % (position, beat.epoch, previous))
            previous = beat.epoch
            if beat.epoch > len(commits):
                self.report.fail("beat %d has epoch %d but only %d commits" % (position, beat.epoch, len(commits)))
            elif beat.epoch and cycle <= commits[beat.epoch - 1][0]:
                self.report.fail("beat %d of epoch %d leaves before its commit" % (position, beat.epoch))
        for cycle, address, data, _ in self.run.rdone:
            done = sum(1 for _, d in commits if d < cycle)
            started = sum(1 for s, _ in commits if s <= cycle)
            if address & 0xFFC == gz.REG_EPOCH and not done <= data <= started:
                self.report.fail("EPOCH read at cycle %d is %d, expected %d to %d" % (cycle, data, done, started))
            if address & 0xFFC == gz.REG_STATUS and not data & gz.STATUS_COMMIT_PENDING:
                late = [p for p, (c, b) in enumerate(self.beats) if c > cycle and b.epoch < done]
                if late:
                    self.report.fail("beat %d of an old epoch leaves after COMMIT_PENDING read clear at cycle %d"
                                     % (late[0], cycle))

    def match_entries(self):
        pointer = [0] * gz.NUM_VENUES
        self.beat_entry = [None] * len(self.beats)
        self.published = [[] for _ in range(gz.NUM_VENUES)]
        stamp_bits = 16 if self.build == "nbbo" else 64
        for position, (cycle, beat) in enumerate(self.beats):
            if not beat.flags & gz.FLAG_LIVE:
                continue
            venue = beat.cause
            entries = self.entries[venue]
            k = pointer[venue]
            while k < len(entries) and not (
                    entries[k].symbol == beat.symbol
                    and entries[k].stamp & ((1 << stamp_bits) - 1) == beat.stamp
                    and entries[k].cycle < cycle):
                k += 1
            if k == len(entries):
                self.report.fail("beat %d (venue %d symbol %d stamp %x) matches no later entry of its venue"
                                 % (position, venue, beat.symbol, beat.stamp))
                continue
            pointer[venue] = k + 1
            self.beat_entry[position] = entries[k]
            self.published[venue].append((position, k))

    # Counters and drops

    def read_counters(self):
        self.counters = {}
        capture = 0
        clears = self.control.clears
        for cycle, address, data, response in self.run.rdone:
            if not gz.COUNTER_BASE <= address < gz.COUNTER_BASE + gz.COUNTER_STRIDE * gz.NUM_VENUES:
                continue
            venue, offset = divmod(address - gz.COUNTER_BASE, gz.COUNTER_STRIDE)
            if offset in (gz.CNT_ACCEPTED, gz.CNT_REJECTED, gz.CNT_DROPPED):
                capture = (cycle, venue, offset, data)
            elif offset - 4 in (gz.CNT_ACCEPTED, gz.CNT_REJECTED, gz.CNT_DROPPED) and capture:
                if capture[1:3] == (venue, offset - 4):
                    cleared = any(c >> venue & 1 for _, c in clears)
                    if not cleared:
                        self.counters[(venue, offset - 4)] = (capture[0], data << 32 | capture[3])
            elif offset == gz.CNT_MAX_DEPTH:
                self.counters[(venue, gz.CNT_MAX_DEPTH)] = (cycle, data)
        offered = [0] * gz.NUM_VENUES
        last_accept = [-1] * gz.NUM_VENUES
        for cycle, venue, _, _ in self.run.accepts:
            offered[venue] += 1
            last_accept[venue] = max(last_accept[venue], cycle)
        self.dropped = [None] * gz.NUM_VENUES
        for venue in range(gz.NUM_VENUES):
            reads = [self.counters.get((venue, o)) for o in (gz.CNT_ACCEPTED, gz.CNT_REJECTED, gz.CNT_DROPPED)]
            if None in reads or any(r[0] < last_accept[venue] + 20 for r in reads):
                continue
            accepted, rejected, dropped = (r[1] for r in reads)
            self.dropped[venue] = dropped
            valid = len(self.entries[venue]) + self.ingress.heartbeats[venue]
            if accepted + rejected + dropped != offered[venue]:
                self.report.fail("venue %d counters %d + %d + %d do not add up to %d beats"
                                 % (venue, accepted, rejected, dropped, offered[venue]))
            if rejected != self.ingress.rejected[venue]:
                self.report.fail("venue %d REJECTED is %d, expected %d" % (venue, rejected, self.ingress.rejected[venue]))
            if accepted + dropped != valid:
                self.report.fail("venue %d ACCEPTED + DROPPED is %d, expected %d" % (venue, accepted + dropped, valid))
            depth = self.counters.get((venue, gz.CNT_MAX_DEPTH))
            if depth and self.entries[venue] and accepted > self.ingress.heartbeats[venue] and depth[1] == 0:
                self.report.fail("venue %d MAX_DEPTH is zero after stored entries" % venue)

    def check_drops(self):
        """Mark each entry stored, dropped or maybe dropped from the gap flags."""
        self.status = []
        for venue in range(gz.NUM_VENUES):
            entries = self.entries[venue]
            dropped = self.dropped[venue]
            status = ["stored" if dropped == 0 else "maybe"] * len(entries)
            if dropped is None and entries:
                self.report.note("venue %d has no counter read after its traffic, so its drops are unknown" % venue)
            mandatory = 0
            previous = -1
            for position, k in self.published[venue] + [(None, len(entries))]:
                between = range(previous + 1, k)
                noted = [j for j in between if entries[j].gap_sequence]
                own_note = k < len(entries) and entries[k].gap_sequence
                # A stored entry after a noted gap would publish, so the rest of the run was dropped.
                if noted:
                    for j in range(noted[0], k):
                        status[j] = "dropped"
                    mandatory += k - noted[0]
                if position is not None:
                    status[k] = "stored"
                    gap_flag = bool(self.beats[position][1].flags & gz.FLAG_GAP)
                    if not gap_flag and (noted or own_note):
                        self.report.fail("beat %d of venue %d lacks the gap flag after a sequence gap"
                                         % (position, venue))
                    elif not gap_flag:
                        for j in between:
                            status[j] = "stored"
                    elif not noted and not own_note:
                        if not len(between):
                            self.report.fail("beat %d of venue %d has the gap flag without a gap"
                                             % (position, venue))
                        mandatory += 1
                previous = k
            possible = status.count("maybe") + status.count("dropped")
            if dropped is not None and not mandatory <= dropped <= possible:
                self.report.fail("venue %d DROPPED is %d but its gap flags allow %d to %d"
                                 % (venue, dropped, mandatory, possible))
            if self.every >> venue & 1:
                status = self.every_entry_publishes(venue, dropped)
            self.status.append(status)
        for venue, count in self.exact_drops.items():
            if self.dropped[venue] != count:
                self.report.fail("venue %d dropped %s records, expected %d" % (venue, self.dropped[venue], count))

    def every_entry_publishes(self, venue, dropped):
        """Settle each entry of a venue whose every stored record changes its result.

        An entry without a beat was then dropped, so the unpublished entries must
        number exactly DROPPED and each run of them must end at a gap-flagged beat.
        """
        entries = self.entries[venue]
        published = dict((k, position) for position, k in self.published[venue])
        status = ["stored" if k in published else "dropped" for k in range(len(entries))]
        missing = status.count("dropped")
        if entries and dropped is None:
            self.report.fail("venue %d has no counter read, so its %d unpublished entries cannot be settled"
                             % (venue, missing))
        elif missing != (dropped or 0):
            self.report.fail("venue %d has %d entries without a beat but DROPPED is %d"
                             % (venue, missing, dropped or 0))
        lost = 0
        for k in range(1, len(entries)):
            if k in published and status[k - 1] == "dropped":
                position = published[k]
                if not self.beats[position][1].flags & gz.FLAG_GAP:
                    lost += 1
                    if lost <= 5:
                        self.report.fail("venue %d entry %d (cycle %d) has no beat and the next beat %d "
                                         "has no gap flag" % (venue, k - 1, entries[k - 1].cycle, position))
        self.report.note("venue %d: %d entries, %d published, %d without a beat, DROPPED %s"
                         % (venue, len(entries), len(published), missing, dropped))
        return status

    # Order among conforming entries

    def check_order(self):
        """Hold covered entries to stamp order, ties to the lower venue.

        An entry is covered when the case claims its venue conforming, or when
        a SPAN v first last [least] line names it and its venue certainly
        conforms from its accept cycle to the cycle before its beat, the
        latest its token can be released. A span fails when fewer than least
        of its entries are covered, or all of them without least.
        """
        self.conforming_entries = [set() for _ in range(gz.NUM_VENUES)]
        for venue in range(gz.NUM_VENUES):
            if self.conforming >> venue & 1:
                self.conforming_entries[venue] = set(range(len(self.entries[venue])))
        self.shadow = None
        if self.spans:
            self.shadow = Shadow(self)
            for venue, first, last, least in self.spans:
                chosen = [entry for entry in self.entries[venue] if first <= entry.cycle <= last]
                refused = []
                for entry in chosen:
                    reason = self.shadow.covered(venue, entry.index)
                    if reason is None:
                        self.conforming_entries[venue].add(entry.index)
                    else:
                        refused.append((entry, reason))
                covered = len(chosen) - len(refused)
                self.report.note("span of venue %d, cycles %d to %d: %d of %d entries covered"
                                 % (venue, first, last, covered, len(chosen)))
                for entry, reason in refused[:3]:
                    self.report.note("  entry %d (cycle %d) not covered: %s" % (entry.index, entry.cycle, reason))
                needed = len(chosen) if least is None else least
                if covered < needed or not chosen:
                    self.report.fail("span of venue %d, cycles %d to %d: %d entries covered, %d needed"
                                     % (venue, first, last, covered, max(needed, 1)))
        last = None
        inversions = 0
        for position, (cycle, beat) in enumerate(self.beats):
            entry = self.beat_entry[position]
            if entry is None or entry.index not in self.conforming_entries[entry.venue]:
                continue
            key = (entry.stamp, entry.venue)
            if last and key < last[0]:
                inversions += 1
                if inversions <= 10:
                    before = last[2]
                    self.report.fail("beat %d of conforming venue %d (stamp %d, accepted at cycle %d) follows "
                                     "beat %d of venue %d with stamp %d (accepted at cycle %d)"
                                     % (position, entry.venue, entry.stamp, entry.cycle, last[1], before.venue,
                                        before.stamp, before.cycle))
            last = (key, position, entry)
        if self.spans:
            venues = sum(1 for entries in self.conforming_entries if entries)
            self.report.note("order: %d covered entries of %d venues checked, %d inversions"
                             % (sum(len(s) for s in self.conforming_entries), venues, inversions))

    # Isolation of each conforming token

    def token_wait(self):
        """Count the live grants that pass each conforming token while it waits.

        A token is measured when the case claims its venue conforming, or when
        its venue certainly conforms from the token's earliest release to the
        cycle before its beat. Grants are read from the egress order, which is
        the grant order because every op publishes. A grant counts against
        the token only when it is certainly not an older conforming token: its
        stamp is later (equal stamps going to the lower venue), or its venue
        certainly does not conform anywhere in that grant's own release
        window. A grant that may be an older conforming token is left out. N
        counts every venue, the token's own included, that is not certainly
        conforming from the token's earliest release to the cycle before its
        beat. The limit is (L + 2) + (2L + 2) * N with L = 4.

        The specification gives no latest release time, so the count starts at
        the later of the token's earliest release and the grant of its venue's
        previous entry, and only grants whose steady beat puts them there or
        later are counted. A second count from RELEASE_DELAY + 1 cycles after
        accept can hold grants made before the release, and it is reported but
        not failed.
        """
        shadow = self.shadow or Shadow(self)
        if shadow.latency_floor is None:
            self.report.fail("token wait: no live beat while egress was steady")
            return
        for venue in range(gz.NUM_VENUES):
            stored = [k for k, state in enumerate(self.status[venue]) if state != "dropped"]
            if any(self.status[venue][k] != "stored" or shadow.beat_cycle[venue][k] is None for k in stored):
                self.report.fail("token wait: venue %d has stored entries without a beat, so grants cannot be "
                                 "counted" % venue)
                return

        # Sort every grant into a possible older conforming token or certainly not
        not_conforming = [None] * len(self.beats)
        for position in range(len(self.beats)):
            other = self.beat_entry[position]
            if other is not None:
                not_conforming[position] = shadow.never_conforming(other.venue, other.index)
        for venue in range(gz.NUM_VENUES):
            if self.entries[venue]:
                never = sum(1 for k in range(len(self.entries[venue])) if self.status[venue][k] == "stored"
                            and shadow.never_conforming(venue, k))
                measured = sum(1 for k in range(len(self.entries[venue])) if self.status[venue][k] == "stored"
                               and shadow.conforming_token(venue, k))
                self.report.note("token wait: venue %d has %d conforming tokens and %d certainly not conforming "
                                 "of %d entries" % (venue, measured, never, len(self.entries[venue])))
        levels = 4
        beat_cycles = [cycle for cycle, _ in self.beats]
        previous_position = {}
        for venue in range(gz.NUM_VENUES):
            positions = [position for position, _ in self.published[venue]]
            for k in range(1, len(positions)):
                previous_position[positions[k]] = positions[k - 1]
        measured = skipped = failed = 0
        worst = None
        possible = 0
        widest = (0,)
        by_others = {}
        worst_venue = defaultdict(int)
        for position, (cycle, beat) in enumerate(self.beats):
            entry = self.beat_entry[position]
            if entry is None or not shadow.conforming_token(entry.venue, entry.index):
                continue
            if not shadow.steady_between(entry.cycle, cycle):
                skipped += 1
                continue
            bounds = shadow.venue(entry.venue)
            if bounds.claimed and not bounds.known:
                earliest = entry.cycle + RELEASE_DELAY
            else:
                earliest = bounds.earliest[bounds.position[entry.index]]
            key = (entry.stamp, entry.venue)
            first = max(bisect.bisect_left(beat_cycles, earliest + shadow.delay_bound),
                        previous_position.get(position, -1) + 1)
            count = reach = 0
            for other_position in range(bisect.bisect_left(beat_cycles, entry.cycle + RELEASE_DELAY + 1), position):
                other = self.beat_entry[other_position]
                if other is None:
                    continue
                if (other.stamp, other.venue) < key and not not_conforming[other_position]:
                    continue
                reach += 1
                if other_position >= first:
                    count += 1
            others = sum(1 for venue in range(gz.NUM_VENUES) if shadow.doubt(venue, earliest, cycle - 1) is not None)
            bound = (levels + 2) + (2 * levels + 2) * others
            if reach > bound:
                possible += 1
                widest = max(widest, (reach - bound, reach, bound, entry.venue, entry.cycle))
            measured += 1
            worst_venue[entry.venue] = max(worst_venue[entry.venue], count)
            if worst is None or (count - bound, count) > (worst[0] - worst[1], worst[0]):
                worst = (count, bound, entry, position)
            by_others[others] = max(by_others.get(others, 0), count)
            if count > bound:
                failed += 1
                if failed <= 10:
                    self.report.fail("token wait: venue %d entry accepted at cycle %d (beat %d) waited through %d "
                                     "other grants, above %d with %d venues that may not conform"
                                     % (entry.venue, entry.cycle, position, count, bound, others))
        if not measured:
            self.report.fail("token wait: no conforming token was measured")
            return
        count, bound, entry, position = worst
        self.report.note("token wait: %d tokens measured, %d skipped near held egress; closest to its bound "
                         "venue %d cycle %d with %d of %d"
                         % (measured, skipped, entry.venue, entry.cycle, count, bound))
        self.report.note("token wait: worst per venue %s"
                         % " ".join("%d:%d" % (v, worst_venue[v]) for v in sorted(worst_venue)))
        self.report.note("token wait: worst and bound by the number N of venues that may not conform: %s"
                         % " ".join("N=%d:%d/%d" % (n, by_others[n], (levels + 2) + (2 * levels + 2) * n)
                                    for n in sorted(by_others)))
        if possible:
            self.report.note("token wait: %d tokens may be above the bound if every grant from the fourth cycle after "
                             "accept is counted, most venue %d cycle %d with %d of %d"
                             % (possible, widest[3], widest[4], widest[1], widest[2]))
        if failed:
            self.report.fail("token wait: %d tokens above the isolation bound" % failed)

    def index_entries(self):
        self.by_symbol = [defaultdict(list) for _ in range(gz.NUM_VENUES)]
        self.cycles = []
        self.stamps = []
        self.positions = []
        self.published_index = []
        for venue in range(gz.NUM_VENUES):
            for entry in self.entries[venue]:
                self.by_symbol[venue][entry.symbol].append(entry.index)
            self.cycles.append([e.cycle for e in self.entries[venue]])
            self.stamps.append([e.stamp for e in self.entries[venue]])
            self.positions.append([p for p, _ in self.published[venue]])
            self.published_index.append([k for _, k in self.published[venue]])
        self.symbol_columns = {}
        for venue in range(gz.NUM_VENUES):
            for symbol, indexes in self.by_symbol[venue].items():
                self.symbol_columns.setdefault(symbol, [None] * gz.NUM_VENUES)[venue] = indexes

    # Results

    def chain(self, venue, symbol, limit):
        """Possible column values from the entries of the symbol below index limit."""
        indexes = self.by_symbol[venue].get(symbol, [])
        values = []
        k = bisect.bisect_left(indexes, limit) - 1
        while k >= 0:
            index = indexes[k]
            state = self.status[venue][index]
            if state != "dropped":
                values.append(self.entries[venue][index].quote)
                if state == "stored":
                    return values
            k -= 1
        values.append(None)
        return values

    def windows(self, position, cycle, symbol, own):
        """Return each column's window of entries and one row drawn from its values.

        A column's values are its chain below low and the entries of the symbol in
        [low, high). The row takes each venue's latest value that is older than the
        op by stamp (a sweep op takes the latest possible value), which is most
        often the row the op really saw, so a match on it settles the beat without
        listing every column.
        """
        windows = []
        row = []
        own_venue = own.venue if own is not None else -1
        limit = cycle - 2
        columns = self.symbol_columns.get(symbol, NO_ENTRIES)
        for venue in range(gz.NUM_VENUES):
            if venue == own_venue:
                windows.append(None)
                row.append(own.quote)
                continue
            indexes = columns[venue]
            if not indexes:
                windows.append((0, 0))
                row.append(None)
                continue
            published = self.published_index[venue]
            slot = bisect.bisect_left(self.positions[venue], position)
            low = published[slot - 1] + 1 if slot > 0 else 0
            high = published[slot] if slot < len(published) else len(self.entries[venue])
            cycles = self.cycles[venue]
            if high and cycles[high - 1] >= limit:
                high = bisect.bisect_left(cycles, limit, 0, high)
            stamps = self.stamps[venue]
            if own is not None and self.conforming >> venue & 1 and self.conforming >> own_venue & 1:
                if venue < own_venue:
                    bound = bisect.bisect_right(stamps, own.stamp)
                else:
                    bound = bisect.bisect_left(stamps, own.stamp)
                low, high = max(low, bound), min(high, bound)
            if high < low:
                high = low
            windows.append((low, high))

            # Pick the latest value that the op can have seen
            first = bisect.bisect_left(indexes, low)
            k = bisect.bisect_left(indexes, high, first) - 1
            status = self.status[venue]
            while k >= first:
                index = indexes[k]
                if status[index] != "dropped" and (
                        own is None or stamps[index] < own.stamp
                        or (stamps[index] == own.stamp and venue < own_venue)):
                    break
                k -= 1
            if k < first:
                k = first - 1
                while k >= 0 and status[indexes[k]] == "dropped":
                    k -= 1
            row.append(self.entries[venue][indexes[k]].quote if k >= 0 else None)
        return windows, row

    def candidates(self, windows, symbol, own):
        """List every possible value of each column."""
        columns = []
        for venue, window in enumerate(windows):
            if window is None:
                columns.append([own.quote])
                continue
            low, high = window
            values = self.chain(venue, symbol, low)
            indexes = self.by_symbol[venue].get(symbol, [])
            for k in range(bisect.bisect_left(indexes, low), bisect.bisect_left(indexes, high)):
                if self.status[venue][indexes[k]] != "dropped":
                    values.append(self.entries[venue][indexes[k]].quote)
            columns.append(list(dict.fromkeys(values)))
        return columns

    def check_results(self):
        phases = self.phases
        current = 0
        configs = self.control.configs
        failed = 0
        for position, (cycle, beat) in enumerate(self.beats):
            if beat.epoch >= len(configs):
                continue
            own = self.beat_entry[position]
            if beat.flags & gz.FLAG_LIVE and own is None:
                continue
            config = configs[beat.epoch]
            windows, row = self.windows(position, cycle, beat.symbol, own)
            columns = None
            lower = current
            if own is not None:
                while lower + 1 < len(phases) and phases[lower + 1][1] < own.cycle:
                    lower += 1
            chosen = None
            p = lower
            try:
                while p < len(phases) and (p == lower or phases[p][0] <= cycle):
                    mask = gz.effective_mask(config, phases[p][2], phases[p][3])
                    if gz.consolidate(self.build, row, mask, config) == beat.result:
                        chosen = p
                        break
                    if columns is None:
                        columns = self.candidates(windows, beat.symbol, own)
                    if feasible(self.build, beat.result, columns, mask, config):
                        chosen = p
                        break
                    p += 1
            except Undecided as reason:
                self.report.fail("beat %d could not be decided: %s" % (position, reason))
                continue
            if chosen is None:
                failed += 1
                if failed <= 10:
                    mask = gz.effective_mask(config, phases[lower][2], phases[lower][3])
                    self.report.fail("beat %d (symbol %d, %s) is not the consolidation of any allowed row; "
                                     "mask %04x, expected for one row %s" % (
                                         position, beat.symbol,
                                         "venue %d" % own.venue if own else "sweep", mask,
                                         gz.consolidate(self.build, [c[0] for c in columns], mask, config)))
                continue
            current = chosen
        self.final_phase = current

    def check_suppression(self):
        last = {}
        empty = gz.empty_result(self.build)
        for position, (cycle, beat) in enumerate(self.beats):
            if not beat.flags & gz.FLAG_GAP and last.get(beat.symbol, empty) == beat.result:
                self.report.fail("beat %d repeats the last result of symbol %d without a gap flag"
                                 % (position, beat.symbol))
            last[beat.symbol] = beat.result
        self.last_result = last
        if not any(check[0] == "FINAL" for check in self.run.checks):
            return
        config = self.control.configs[-1]
        phase = self.phases[-1]
        mask = gz.effective_mask(config, phase[2], phase[3])
        symbols = set()
        for venue in range(gz.NUM_VENUES):
            symbols.update(self.by_symbol[venue])
        wrong = 0
        for symbol in sorted(symbols):
            columns = [list(dict.fromkeys(self.chain(v, symbol, len(self.entries[v])))) for v in range(gz.NUM_VENUES)]
            if not feasible(self.build, last.get(symbol, empty), columns, mask, config):
                wrong += 1
                if wrong <= 5:
                    self.report.fail("symbol %d ends with a result that differs from its final row" % symbol)
        self.report.note("final rows checked for %d symbols" % len(symbols))

    # Figures

    def latencies(self):
        worst = defaultdict(int)
        for position, (cycle, beat) in enumerate(self.beats):
            entry = self.beat_entry[position]
            if entry is not None:
                worst[entry.venue] = max(worst[entry.venue], cycle - entry.cycle)
        return worst

    def figures(self):
        run, report = self.run, self.report
        target = gz.LATENCY_TARGET[self.build]
        for check in run.checks:
            name = check[0]
            if name == "LATENCY":
                limit = int(check[1])
                worst = max(self.latencies().values(), default=None)
                if worst is None:
                    report.fail("no live beat to measure latency on")
                else:
                    report.note("latency: worst %d cycles, target %d" % (worst, limit))
                    if worst > limit:
                        report.fail("latency %d cycles is above %d" % (worst, limit))
            elif name == "NODROP":
                venues = int(check[1], 16) if len(check) > 1 else 0xFFFF
                for venue in range(gz.NUM_VENUES):
                    if not venues >> venue & 1:
                        continue
                    if self.entries[venue] and self.dropped[venue] is None:
                        report.fail("venue %d has no counter read, so drops cannot be checked" % venue)
                    elif self.dropped[venue]:
                        report.fail("venue %d dropped %d records" % (venue, self.dropped[venue]))
            elif name == "THROUGHPUT":
                self.throughput(int(check[1]), target)
            elif name == "ISOLATION":
                self.isolation(int(check[1]), int(check[2]), float(check[3]), int(check[4]), int(check[5]))
            elif name == "SWEEP":
                self.sweep(int(check[1]), int(check[2]))
            elif name == "DROPSUM":
                mask, low, high = int(check[1], 16), int(check[2]), int(check[3])
                values = [self.dropped[v] for v in range(gz.NUM_VENUES) if mask >> v & 1]
                if None in values:
                    report.fail("DROPSUM needs every counter read")
                else:
                    report.note("dropped records of venues %04x: %d (allowed %d to %d)" % (mask, sum(values), low, high))
                    if not low <= sum(values) <= high:
                        report.fail("dropped sum %d is outside %d to %d" % (sum(values), low, high))
            elif name == "EXACT":
                self.exact()
            elif name == "TOKENWAIT":
                self.token_wait()
            elif name not in ("CONFORMING", "DROPS", "FINAL", "EVERY", "SPAN"):
                raise CheckError("unknown check %s" % name)

    def exact(self):
        """Compare the segment's beats with the model's, bit for bit."""
        model = gz.Block(self.build, self.run.num_symbols)
        try:
            expected = model.run(self.run.events, self.run.timeline)
        except gz.AmbiguousOrder as reason:
            self.report.fail("exact: the model cannot order this segment: %s" % reason)
            return
        seen = [value for _, value, _ in self.run.egress]
        wrong = 0
        for position, (want, got) in enumerate(zip(expected, seen)):
            if want != got:
                wrong += 1
                if wrong <= 5:
                    self.report.fail("exact: beat %d is %s, expected %s" % (
                        position, gz.beat_hex(self.build, got), gz.beat_hex(self.build, want)))
        if len(expected) != len(seen):
            self.report.fail("exact: %d beats seen, %d expected" % (len(seen), len(expected)))
        self.report.note("exact: %d beats compared, %d differ" % (min(len(seen), len(expected)), wrong))

    def throughput(self, updates, target):
        stored = sum(len(e) for e in self.entries)
        if not self.beats or not self.run.accepts:
            self.report.fail("throughput: no traffic observed")
            return
        first = min(c for c, _, _, _ in self.run.accepts)
        last_accept = max(c for c, _, _, _ in self.run.accepts)
        last_beat = self.beats[-1][0]
        rate = updates / (last_beat - first + 1)
        tail = last_beat - last_accept
        self.report.note("throughput: %d updates, %d stored, %.4f updates per cycle from first accept "
                         "to last beat, last beat %d cycles after last accept" % (updates, stored, rate, tail))
        if stored != updates:
            self.report.fail("throughput: %d of %d updates were stored" % (stored, updates))
        if tail > 2 * target:
            self.report.fail("throughput: last beat is %d cycles after the last accept, above %d"
                             % (tail, 2 * target))

    def isolation(self, loaded_venue, bound, fraction, start, stop):
        loaded = self.latencies()
        if not self.run.baseline:
            self.report.fail("isolation: no BASELINE line")
            return
        try:
            base_run = Run(self.run.baseline).segments[-1]
            base_checker = Checker(base_run, Report())
            base_checker.check()
        except (CheckError, OSError) as reason:
            self.report.fail("isolation: baseline %s cannot be read: %s" % (self.run.baseline, reason))
            return
        baseline = base_checker.latencies()
        for venue in range(gz.NUM_VENUES):
            if venue == loaded_venue or not self.conforming >> venue & 1:
                continue
            if venue not in loaded or venue not in baseline:
                self.report.fail("isolation: venue %d has no latency in both runs" % venue)
                continue
            self.report.note("isolation: venue %d worst latency %d loaded, %d baseline" % (
                venue, loaded[venue], baseline[venue]))
            if loaded[venue] > baseline[venue] + bound:
                self.report.fail("isolation: venue %d worst latency %d is more than %d above %d"
                                 % (venue, loaded[venue], bound, baseline[venue]))
        window_start = start + 200
        slots = stop - window_start
        served = sum(1 for p, (c, b) in enumerate(self.beats)
                     if window_start <= c < stop and self.beat_entry[p] is not None
                     and self.beat_entry[p].venue == loaded_venue)
        share = served / slots
        self.report.note("isolation: venue %d got %.4f of slots, target %.2f" % (loaded_venue, share, fraction))
        if share < fraction:
            self.report.fail("isolation: venue %d got %.4f of slots, below %.2f" % (loaded_venue, share, fraction))

    def sweep(self, commit_cycle, limit):
        touched = set()
        for venue in range(gz.NUM_VENUES):
            for entry in self.entries[venue]:
                if entry.cycle >= commit_cycle - 50:
                    touched.add(entry.symbol)
        swept = {}
        for cycle, beat in self.beats:
            if beat.flags & gz.FLAG_SWEEP and cycle > commit_cycle:
                swept[beat.symbol] = cycle
        missing = [s for s in range(self.run.num_symbols) if s not in swept and s not in touched]
        if missing:
            self.report.fail("sweep: %d symbols without live traffic show no sweep beat, first %d"
                             % (len(missing), missing[0]))
        if not swept:
            self.report.fail("sweep: no sweep beat after the commit")
            return
        span = max(swept.values()) - commit_cycle
        self.report.note("sweep: %d sweep beats, last %d cycles after the commit, target %d"
                         % (len(swept), span, limit))
        if span > limit:
            self.report.fail("sweep: last sweep beat %d cycles after the commit, above %d" % (span, limit))


def main():
    if len(sys.argv) != 2:
        print("usage: check.py CASE_DIR")
        return 2
    report = Report()
    try:
        run = Run(sys.argv[1])
        print("check: %s, %s build, %s mode" % (sys.argv[1], run.build, run.mode))
        for segment in run.segments:
            if len(run.segments) > 1:
                report.note("segment %d of %d" % (segment.index + 1, len(run.segments)))
            Checker(segment, report).check()
    except CheckError as reason:
        report.fail(str(reason))
    if report.failures:
        print("check: FAILED with %d errors" % len(report.failures))
        return 1
    print("check: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
