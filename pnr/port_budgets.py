#!/usr/bin/env python3
"""Share the clock period at the ports of the layout units, from the port times of the synthesized builds."""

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


class Times:
    """The unit pins of the builds and the delays of each unit alone, by signal."""

    def __init__(self):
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
        for kind in ("pin", "launch", "capture"):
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
        elif kind == "through":
            if len(words) != 5:
                raise ValueError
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


def write_budgets(path, node_group, directions, builds):
    modules = collections.defaultdict(list)
    for (module, signal), group in node_group.items():
        time = group.time_out if directions[(module, signal)] == "output" else group.time_in
        if time is not None:
            modules[module].append((signal, time))
    with open(path, "w") as handle:
        handle.write(f"# Generated by pnr/port_budgets.py from the unit port times of the synthesized "
                     f"{' and '.join(builds)} builds. Do not edit.\n")
        handle.write("# Write it again with make pnr-budgets after the RTL changes.\n\n")
        handle.write("set unit_port_times {\n")
        for module in sorted(modules):
            handle.write(f"  {module} {{\n")
            for signal, time in sorted(modules[module]):
                handle.write(f"    {signal} {time}\n")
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

    directions = {pin.node: pin.direction for pin in times.pins}
    count = write_budgets(args.out, node_group, directions, args.builds)
    print(f"port-budgets: wrote {count} unit signals to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
