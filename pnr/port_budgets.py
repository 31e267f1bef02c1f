#!/usr/bin/env python3
"""Share the clock period at the ports of the layout units and the glue, from the synthesized builds' port times."""

import argparse
import collections
import math
import os
import re
import sys

BIT = re.compile(r"\[\d+\]$")
NOT_DATA = ("clk", "rst_n")


class ReportError(Exception):
    pass


class Pin:
    def __init__(self, build, words):
        self.build = build
        self.module, self.place, self.port, self.direction = words[:4]
        self.arrival, self.required = words[4], words[5]
        self.driver = words[6]
        self.readers = [] if words[7] == "-" else words[7].split(",")

    @property
    def node(self):
        return (self.module, BIT.sub("", self.port))

    @property
    def timed(self):
        return self.arrival is not None and self.required is not None

    @property
    def midpoint(self):
        return (self.arrival + self.required) / 2


class GluePort:
    def __init__(self, build, words):
        self.build = build
        self.module, self.port, self.direction = words[:3]
        self.arrival, self.required = words[3], words[4]
        self.driver = words[5]
        self.top_ports = {}
        for entry in [] if words[6] == "-" else words[6].split(","):
            name, time = entry.rsplit("@", 1)
            self.top_ports[name] = None if time == "-" else float(time)

    @property
    def signal(self):
        return BIT.sub("", self.port)


class Times:
    """The unit pins of the builds and the delays of each unit alone, by signal."""

    def __init__(self):
        self.glue = []
        self.glue_modules = set()
        self.glue_through = {}
        self.pins = []
        self.period = set()
        self.launch = {}
        self.capture = {}
        self.through = {}

    def read(self, path, build):
        if not os.path.isfile(path):
            raise ReportError(f"missing report {path}")
        counts = collections.Counter()
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                if line.startswith("#"):
                    match = re.search(r"period ([\d.]+)", line)
                    if match:
                        self.period.add(float(match.group(1)))
                    continue
                words = line.split()
                try:
                    self.read_line(build, words)
                except (IndexError, ValueError):
                    raise ReportError(f"{path}:{number}: cannot read '{line.strip()}'")
                counts[words[0]] += 1
        if not self.period:
            raise ReportError(f"{path}: no period in the header")
        for kind in ("pin", "launch", "capture", "glue"):
            if counts[kind] == 0:
                raise ReportError(f"{path}: no {kind} lines")
        return counts

    def read_line(self, build, words):
        kind = words[0]
        if kind == "pin":
            if len(words) != 9 or words[4] not in ("input", "output"):
                raise ValueError
            times = [None if word == "-" else float(word) for word in words[5:7]]
            pin = Pin(build, words[1:5] + times + words[7:9])
            for reader in pin.readers:
                if reader.startswith("port:") and "@" not in reader:
                    raise ValueError
            self.pins.append(pin)
        elif kind in ("launch", "capture"):
            if len(words) != 4:
                raise ValueError
            if words[3] == "-":
                return
            key = (words[1], BIT.sub("", words[2]))
            value = float(words[3])
            table = self.launch if kind == "launch" else self.capture
            pick = max if kind == "launch" else min
            table[key] = pick(table.get(key, value), value)
        elif kind == "glue":
            if len(words) != 8 or words[3] not in ("input", "output"):
                raise ValueError
            times = [None if word == "-" else float(word) for word in words[4:6]]
            self.glue.append(GluePort(build, words[1:4] + times + words[6:8]))
            self.glue_modules.add(words[1])
        elif kind == "through":
            if len(words) != 5:
                raise ValueError
            if words[1] in self.glue_modules:
                key = (words[1], words[2], words[3])
                self.glue_through[key] = max(self.glue_through.get(key, -math.inf), float(words[4]))
                return
            key = (words[1], words[2], BIT.sub("", words[3]))
            self.through[key] = max(self.through.get(key, -math.inf), float(words[4]))
        else:
            raise ValueError


class Joins:
    def __init__(self):
        self.parent = {}

    def find(self, item):
        self.parent.setdefault(item, item)
        while self.parent[item] != item:
            self.parent[item] = self.parent[self.parent[item]]
            item = self.parent[item]
        return item

    def join(self, first, second):
        self.parent[self.find(first)] = self.find(second)


def owner(pin_name, places):
    path = pin_name.rsplit("/", 1)[0]
    while "/" in path or path in places:
        if path in places:
            return path
        path = path.rsplit("/", 1)[0]
    return "glue"


class Group:
    """Unit signals that nets join without a cell between them, with a driving and a reading side."""

    def __init__(self):
        self.nodes = set()
        self.fixed_driver = None
        self.port_required = math.inf
        self.glue_low = -math.inf
        self.glue_high = math.inf
        self.glue_arrival = -math.inf
        self.glue_required = math.inf
        self.launch = -math.inf
        self.capture = math.inf
        self.arrival_out = self.arrival_in = -math.inf
        self.required_out = self.required_in = math.inf
        self.time_out = self.time_in = None
        self.has_drivers = self.has_readers = False

    def name(self):
        return ", ".join(f"{module}.{signal}" for module, signal in sorted(self.nodes)[:3]) + \
            (" .." if len(self.nodes) > 3 else "")


def build_groups(times):
    places = collections.defaultdict(set)
    for pin in times.pins:
        places[pin.build].add(pin.place)
    data = [pin for pin in times.pins if pin.port not in NOT_DATA]

    # Join the signals whose ports one net wires together
    joined = Joins()
    by_net = collections.defaultdict(list)
    for pin in data:
        joined.find(pin.node)
        if pin.driver != "-":
            by_net[(pin.build, pin.driver)].append(pin)
    for net_pins in by_net.values():
        for pin in net_pins[1:]:
            joined.join(pin.node, net_pins[0].node)
    groups = collections.defaultdict(Group)
    for pin in data:
        group = groups[joined.find(pin.node)]
        group.nodes.add(pin.node)
        if pin.direction == "output":
            group.has_drivers = True
        else:
            group.has_readers = True

    # Bound each group where it meets a top port or glue
    # A net that glue drives is due at the middle between its arrival and the
    # earliest time that a unit on it needs it.
    net_required = {}
    for key, net_pins in by_net.items():
        required = [pin.required for pin in net_pins if pin.timed and pin.direction == "input"]
        if required:
            net_required[key] = min(required)
    for pin in data:
        group = groups[joined.find(pin.node)]
        if not pin.timed:
            continue
        if pin.direction == "input" and pin.driver.startswith("port:"):
            group.fixed_driver = max(group.fixed_driver or -math.inf, pin.arrival)
        elif pin.direction == "input" and owner(pin.driver, places[pin.build]) == "glue":
            required = net_required[(pin.build, pin.driver)]
            group.glue_low = max(group.glue_low, (pin.arrival + required) / 2)
            group.glue_arrival = max(group.glue_arrival, pin.arrival)
        elif pin.direction == "output":
            for reader in pin.readers:
                if reader.startswith("port:"):
                    required = reader.rsplit("@", 1)[1]
                    if required != "-":
                        group.port_required = min(group.port_required, float(required))
                elif reader == "glue":
                    group.glue_high = min(group.glue_high, pin.midpoint)
                    group.glue_required = min(group.glue_required, pin.required)

    # Add each unit's own launch and capture times
    node_group = {node: groups[joined.find(node)] for node in joined.parent}
    for node, value in times.launch.items():
        if node in node_group:
            node_group[node].launch = max(node_group[node].launch, value)
    for node, value in times.capture.items():
        if node in node_group:
            node_group[node].capture = min(node_group[node].capture, value)
    return list(groups.values()), node_group


def propagate(groups, edges):
    """Latest arrivals forward and earliest required times backward over the groups."""
    for group in groups:
        group.arrival_out = group.fixed_driver if group.fixed_driver is not None else group.launch
        group.arrival_in = max(group.arrival_out, group.glue_low)
        group.required_in = group.capture
        group.required_out = min(group.required_in, group.glue_high, group.port_required)
    for _ in range(len(groups) + 1):
        changed = False
        for source, target, weight in edges:
            if target.fixed_driver is None and source.arrival_in + weight > target.arrival_out:
                target.arrival_out = source.arrival_in + weight
                target.arrival_in = max(target.arrival_out, target.glue_low)
                changed = True
            if target.required_out - weight < source.required_in:
                source.required_in = target.required_out - weight
                source.required_out = min(source.required_in, source.glue_high, source.port_required)
                changed = True
        if not changed:
            return True
    return False


def settle(groups, edges):
    """Give way where a glue share leaves the units no window. Glue that drives a group is then due no
    later than its readers need it, and glue that reads a group no earlier than its drivers have it,
    but never beyond the glue's own arrival or required time in the block."""
    shares = {id(group): (group.glue_low, group.glue_high) for group in groups}
    for _ in range(4):
        if not propagate(groups, edges):
            return False
        changed = False
        for group in groups:
            low, high = shares[id(group)]
            if low > group.required_in:
                low = max(group.required_in, group.glue_arrival)
            if high < group.arrival_out:
                high = min(group.arrival_out, group.glue_required)
            if (low, high) != (group.glue_low, group.glue_high):
                group.glue_low, group.glue_high = low, high
                changed = True
        if not changed:
            break
    return propagate(groups, edges)


def share(groups, cycle):
    """The driving side's time is the middle of the window that the drivers and readers leave, or the
    time of glue or a top port that reads it. The reading side takes the same time, unless glue or a
    top port drives it later."""
    for group in groups:
        arrival = 0.0 if group.arrival_out == -math.inf else group.arrival_out
        if group.has_drivers:
            if group.has_readers and group.required_in != math.inf:
                time = (arrival + group.required_in) / 2
            elif group.has_readers:
                time = (arrival + cycle) / 2
            else:
                time = math.inf
            time = min(time, group.glue_high, group.port_required)
            group.time_out = None if time == math.inf else time
        if group.has_readers:
            low = max(group.glue_low, group.fixed_driver if group.fixed_driver is not None else -math.inf)
            if group.time_out is not None:
                time = max(group.time_out, low)
            elif low != -math.inf:
                time = low
            elif group.required_in != math.inf:
                time = group.required_in / 2
            else:
                time = None
            group.time_in = time

    # Round both sides alike where they meet, so that the two delays add up to the cycle
    # A side that faces only glue or a top port rounds in the units' favour,
    # so that a unit never loses the fraction to the rounding.
    for group in groups:
        if group.time_out is not None and group.time_in is not None and group.time_in > group.time_out + 0.5:
            group.time_out, group.time_in = math.floor(group.time_out), math.ceil(group.time_in)
        elif group.time_out is None and group.time_in is not None:
            group.time_in = math.floor(group.time_in)
        elif group.time_in is None and group.time_out is not None:
            group.time_out = math.ceil(group.time_out)
        else:
            for side in ("time_out", "time_in"):
                if getattr(group, side) is not None:
                    setattr(group, side, round(getattr(group, side)))
        if group.time_out is not None and group.time_in is not None and group.time_in < group.time_out:
            group.time_in = group.time_out


def glue_shares(times, unit_times):
    """The time of the net at each glue port, on both sides of it alike.

    A net that a unit drives is due at that unit's share, and a net that glue
    drives to units at the units' share, so the glue takes the rest of the
    period. A net that glue drives to a top output is due by the port's
    required time. A net between glue modules alone is due at the middle of
    its window, over both builds. A glue port on a top input, or with no
    timed path in the block, keeps the block's maximum delays. Returns the
    times by module and port bit, the ports that keep the block's minimum
    delays (top inputs, and top outputs that nothing else reads), and the
    problems found."""
    unit_pins = collections.defaultdict(list)
    for pin in times.pins:
        if pin.driver != "-" and pin.port not in NOT_DATA:
            unit_pins[(pin.build, pin.driver)].append(pin)
    glue_modules = collections.defaultdict(set)
    for port in times.glue:
        if port.driver != "-":
            glue_modules[(port.build, port.driver)].add(port.module)

    candidates = collections.defaultdict(list)
    block_only = collections.defaultdict(list)
    facing = collections.defaultdict(set)
    problems = []
    for port in times.glue:
        key = (port.module, port.port)
        if port.driver == "-":
            problems.append(f"{port.build} {port.module}.{port.port} has no driver")
            continue
        pins = unit_pins.get((port.build, port.driver), [])
        driving = [unit_times.get(pin.node) for pin in pins if pin.direction == "output"]
        reading = [unit_times.get(pin.node) for pin in pins if pin.direction == "input"]
        top_outputs = [time for name, time in port.top_ports.items() if f"port:{name}" != port.driver]
        block_only[key].append(port.driver.startswith("port:")
                               or (not pins and len(glue_modules[(port.build, port.driver)]) == 1))
        if port.driver.startswith("port:"):
            candidates[key].append(("block", None))
        elif driving:
            timed = [time for time in driving if time is not None]
            candidates[key].append(("unit", max(timed)) if timed else ("untimed", None))
            facing[key].update(("output", pin.node) for pin in pins if pin.direction == "output")
        elif reading or top_outputs:
            timed = [time for time in reading + top_outputs if time is not None]
            kind = "unit" if reading else "port"
            candidates[key].append((kind, min(timed)) if timed else ("untimed", None))
            facing[key].update(("input", pin.node) for pin in pins if pin.direction == "input")
        elif port.arrival is None or port.required is None:
            candidates[key].append(("untimed", None))
        else:
            candidates[key].append(("window", (port.arrival, port.required)))

    shares = {}
    rules = collections.Counter()
    directions = {(port.module, port.port): port.direction for port in times.glue}
    for key, found in candidates.items():
        kinds = {kind for kind, _ in found}
        if "block" in kinds:
            if len(kinds) > 1:
                problems.append(f"{key[0]}.{key[1]} is a top input in one build and not in another")
            shares[key] = None
            rules["block"] += 1
            continue
        found = [(kind, time) for kind, time in found if kind != "untimed"]
        if not found:
            shares[key] = None
            rules["untimed"] += 1
            continue
        fixed = [time for kind, time in found if kind != "window"]
        if fixed:
            if len(fixed) != len(found) or len(set(fixed)) > 1:
                problems.append(f"{key[0]}.{key[1]} has the times {sorted(set(fixed))} and windows in the builds")
            time = min(fixed) if directions[key] == "output" else max(fixed)
            rules["unit" if "unit" in kinds else "port"] += 1
        else:
            arrival = max(window[0] for _, window in found)
            required = min(window[1] for _, window in found)
            time = round((arrival + required) / 2)
            rules["window"] += 1
        shares[key] = round(time)
    block = {key for key, flags in block_only.items() if all(flags) and key in shares}
    return shares, block, rules, problems, facing


def glue_allowance(times, unit_times, margin, rounds=10):
    """Tighten the unit sides of each path through glue until it has the allowance of a path through a unit.

    The window that the budgets leave a path from a glue input to a glue
    output is its delay in the block, less rounding, because each unit side
    takes the middle of its own window. The glue's port buffers and wires
    need the same allowance as a unit's. A path short of its delay plus the
    allowance takes the shortfall from the unit that drives its input and
    the unit that reads its output, half each, or all from the one that is a
    unit. Returns the unit sides moved and the paths left short."""
    moved = {}
    for _ in range(rounds):
        shares, _, _, _, facing = glue_shares(times, unit_times)
        bits = collections.defaultdict(list)
        for module, port in shares:
            bits[(module, BIT.sub("", port))].append(port)
        demands = {}
        short = []
        for (module, source, target), delay in sorted(times.glue_through.items()):
            sources = [port for port in bits.get((module, source), []) if shares.get((module, port)) is not None]
            if not sources or shares.get((module, target)) is None:
                continue
            start = max(shares[(module, port)] for port in sources)
            missing = delay + margin - (shares[(module, target)] - start)
            if missing <= 0.5:
                continue
            drivers = {node for port in sources if shares[(module, port)] == start
                       for side, node in facing[(module, port)] if side == "output"}
            readers = {node for side, node in facing[(module, target)] if side == "input"}
            if not drivers and not readers:
                short.append((missing, module, source, target))
                continue
            earlier = math.ceil(missing / 2) if readers else math.ceil(missing)
            later = math.ceil(missing - earlier) if drivers else math.ceil(missing)
            for node in drivers:
                demands[node] = min(demands.get(node, math.inf), unit_times[node] - earlier)
            for node in readers:
                demands[node] = max(demands.get(node, -math.inf), unit_times[node] + later)
        if not demands:
            return moved, short
        for node, time in demands.items():
            moved.setdefault(node, unit_times[node])
            unit_times[node] = time
    return moved, short


def by_signal(bits):
    """Whole signals where every bit has one value, and the bits of the others."""
    signals = collections.defaultdict(dict)
    for port, value in bits.items():
        signals[BIT.sub("", port)][port] = value
    entries = []
    for signal, members in signals.items():
        values = set(members.values())
        if len(values) == 1:
            entries.append((signal, values.pop()))
        else:
            entries.extend(sorted(members.items()))
    return entries


def read_committed(path):
    """The unit shares of a budgets file, by module and signal."""
    committed = {}
    module = None
    with open(path) as handle:
        for line in handle:
            if line.startswith("set ") and not line.startswith("set unit_port_times"):
                break
            match = re.match(r"^  (\S+) \{$", line)
            if match:
                module = match.group(1)
                continue
            match = re.match(r"^    (\S+) (-?\d+)$", line)
            if match and module is not None:
                committed[(module, match.group(1))] = int(match.group(2))
    return committed


def write_budgets(path, unit_times, builds, glue=None):
    modules = collections.defaultdict(list)
    for (module, signal), time in unit_times.items():
        if time is not None:
            modules[module].append((signal, time))
    block_ports = collections.defaultdict(list)
    if glue is not None:
        shares, block = glue
        per_module = collections.defaultdict(dict)
        block_bits = collections.defaultdict(dict)
        for (module, port), time in shares.items():
            if time is not None:
                per_module[module][port] = time
            block_bits[module][port] = (module, port) in block
        for module, bits in per_module.items():
            modules[module].extend(by_signal(bits))
        for module, bits in block_bits.items():
            block_ports[module] = [signal for signal, flag in by_signal(bits) if flag]
    with open(path, "w") as handle:
        handle.write(f"# Generated by pnr/port_budgets.py from the unit and glue port times of the synthesized "
                     f"{' and '.join(builds)} builds. Do not edit.\n")
        handle.write("# Write it again with make pnr-budgets after the RTL changes.\n\n")
        handle.write("set unit_port_times {\n")
        for module in sorted(modules):
            handle.write(f"  {module} {{\n")
            for signal, time in sorted(modules[module]):
                handle.write(f"    {signal} {time}\n")
            handle.write("  }\n")
        handle.write("}\n")
        if glue is not None:
            handle.write("\n# Glue ports on top inputs, or on top outputs that nothing else reads, with the block's "
                         "minimum delays\n")
            handle.write("set glue_block_ports {\n")
            for module in sorted(block_ports):
                if block_ports[module]:
                    handle.write(f"  {module} {{\n")
                    for signal in sorted(block_ports[module]):
                        handle.write(f"    {signal}\n")
                    handle.write("  }\n")
            handle.write("}\n")
    return sum(len(signals) for signals in modules.values())


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("pnr_dir", help="folder with one folder per build, each holding port_times.txt")
    parser.add_argument("builds", nargs="+")
    parser.add_argument("--uncertainty", type=float, required=True, help="clock uncertainty, ps")
    parser.add_argument("--through-margin", type=float, required=True,
                        help="ps added to every path from an input to an output of one unit")
    parser.add_argument("--out", required=True)
    parser.add_argument("--keep", help="committed budgets, which no unit side may be made easier than")
    parser.add_argument("--worst", type=int, default=12, help="groups to print")
    args = parser.parse_args()

    times = Times()
    try:
        for build in args.builds:
            counts = times.read(os.path.join(args.pnr_dir, build, "port_times.txt"), build)
            print(f"port-budgets: {build}: {counts['pin']} unit pins, {counts['through']} paths through units")
    except ReportError as error:
        print(f"port-budgets: {error}", file=sys.stderr)
        return 1
    if len(times.period) != 1:
        print(f"port-budgets: the builds were timed at different periods {sorted(times.period)}", file=sys.stderr)
        return 1
    cycle = times.period.pop() - args.uncertainty

    groups, node_group = build_groups(times)
    edges = []
    for (module, source, target), delay in times.through.items():
        if (module, source) in node_group and (module, target) in node_group \
                and node_group[(module, source)] is not node_group[(module, target)]:
            edges.append((node_group[(module, source)], node_group[(module, target)], delay + args.through_margin))
    shares = {id(group): (group.glue_low, group.glue_high) for group in groups}
    if not settle(groups, edges):
        print("port-budgets: the paths through the units form a loop whose times do not settle", file=sys.stderr)
        return 1
    share(groups, cycle)

    # Report the groups that keep the least slack on either side
    rows = []
    for group in groups:
        if group.time_out is not None and group.arrival_out != -math.inf and group.fixed_driver is None:
            rows.append((group.time_out - group.arrival_out, "drivers", group, group.time_out))
        if group.time_in is not None and group.required_in != math.inf:
            rows.append((group.required_in - group.time_in, "readers", group, group.time_in))
    rows.sort(key=lambda row: row[0])
    print(f"port-budgets: {len(groups)} groups of joined signals, {len(edges)} paths through units")
    print(f"port-budgets: the {args.worst} least slacks that a side keeps under its budget")
    for slack, side, group, time in rows[:args.worst]:
        print(f"  {slack:8.1f}  {side:7}  time {time:6.0f}  {group.name()}")
    short = sum(1 for row in rows if row[0] < -0.5)
    if short:
        print(f"port-budgets: {short} sides keep negative slack beyond the rounding to whole ps")
    for group in groups:
        if group.time_out is not None and group.time_in is not None and group.time_in > group.time_out:
            print(f"port-budgets: readers take {group.time_in - group.time_out} ps after the drivers on "
                  f"{group.name()}, because glue or a top port drives the group later")

    for group in groups:
        low, high = shares[id(group)]
        if group.glue_low < low:
            print(f"port-budgets: the glue that drives {group.name()} keeps {group.glue_low - group.glue_arrival:.1f} ps "
                  f"of its {low - group.glue_arrival:.1f} ps share, because the readers need it earlier")
        if group.glue_high > high:
            print(f"port-budgets: the glue that reads {group.name()} keeps {group.glue_required - group.glue_high:.1f} "
                  f"ps of its {group.glue_required - high:.1f} ps share, because the drivers have it later")

    # Check every path through a unit against the budgets at its two ports
    short = [(target.time_out - source.time_in - weight, source, target) for source, target, weight in edges
             if source.time_in is not None and target.time_out is not None
             and target.time_out - source.time_in < weight - 0.5]
    for slack, source, target in sorted(short, key=lambda row: row[0])[:args.worst]:
        print(f"port-budgets: {slack:.1f} ps on the path from {source.name()} to {target.name()}")

    # Keep every unit side at least as strict as in the committed budgets
    # A driving side takes the earlier of the two times and a reading side the
    # later, so that no unit laid out under the committed budgets is relaxed.
    # A connection whose side moved then adds up to more than the period less
    # the uncertainty.
    directions = {pin.node: pin.direction for pin in times.pins}
    unit_times = {}
    for node, group in node_group.items():
        unit_times[node] = group.time_out if directions[node] == "output" else group.time_in
    if args.keep:
        try:
            committed = read_committed(args.keep)
        except OSError as error:
            print(f"port-budgets: {error}", file=sys.stderr)
            return 1
        held = 0
        for node, time in sorted(unit_times.items()):
            kept = committed.get(node)
            if kept is None or time == kept:
                continue
            stricter = min if directions[node] == "output" else max
            unit_times[node] = kept if time is None else stricter(time, kept)
            if unit_times[node] == kept:
                held += 1
            else:
                print(f"port-budgets: {node[0]}.{node[1]} ({directions[node]}) tightened from {kept} to {time}")
        print(f"port-budgets: {held} unit sides keep the stricter committed time over the one computed")

    # Give every path through glue the allowance of a path through a unit
    moved, short = glue_allowance(times, unit_times, args.through_margin)
    for node, time in sorted(moved.items()):
        print(f"port-budgets: {node[0]}.{node[1]} ({directions[node]}) tightened from {time} to {unit_times[node]} "
              f"for a path through glue")
    for missing, module, source, target in sorted(short, reverse=True)[:args.worst]:
        print(f"port-budgets: the path through {module} from {source} to {target} is {missing:.1f} ps short, "
              f"with no unit beside it")

    # Check every path through a unit against the final budgets
    for (module, source, target), delay in sorted(times.through.items()):
        start, end = unit_times.get((module, source)), unit_times.get((module, target))
        if start is not None and end is not None and end - start < delay + args.through_margin - 0.5:
            print(f"port-budgets: {end - start - delay - args.through_margin:.1f} ps on the path through {module} "
                  f"from {source} to {target}")

    # Give each glue port the other side's share of its net
    shares, block, rules, problems, _ = glue_shares(times, unit_times)
    print(f"port-budgets: {len(shares)} glue port bits, {rules['unit']} facing units, {rules['port']} facing "
          f"top outputs, {rules['window']} between glue modules, {rules['block']} on top inputs and "
          f"{rules['untimed']} with no timed path")
    for problem in problems:
        print(f"port-budgets: {problem}", file=sys.stderr)
    if problems:
        return 1

    count = write_budgets(args.out, unit_times, args.builds, (shares, block))
    print(f"port-budgets: wrote {count} unit signals to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
