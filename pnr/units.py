#!/usr/bin/env python3
"""Split a synthesized netlist into its layout units and plan the layouts of the builds."""

import argparse
import filecmp
import os
import re
import shutil
import sys

MODULE_START = re.compile(r"^module\s+(\S+?)\s*\(", re.MULTILINE)
INSTANCE = re.compile(r"^\s*(\\?\S+)\s+(\\\S+\s|\S+)\s*\(", re.MULTILINE)


def read_modules(path):
    with open(path) as handle:
        text = handle.read()
    modules = {}
    for match in MODULE_START.finditer(text):
        end = text.find("\nendmodule", match.start())
        if end < 0:
            raise SystemExit(f"units: {path}: module {match.group(1)} has no endmodule")
        modules[match.group(1)] = text[match.start():end + len("\nendmodule")] + "\n"
    return modules


def instances(name, modules):
    return [(cell, instance.strip()) for cell, instance in INSTANCE.findall(modules[name]) if cell in modules]


def below(name, modules):
    found = []
    for cell, _ in instances(name, modules):
        if cell != name and cell not in found:
            found.append(cell)
            found.extend(module for module in below(cell, modules) if module not in found)
    return found


def paths_of(top, modules):
    paths = {}
    pending = [(top, "")]
    while pending:
        name, prefix = pending.pop()
        for cell, instance in instances(name, modules):
            path = prefix + instance.lstrip("\\")
            paths.setdefault(cell, []).append(path)
            pending.append((cell, path + "/"))
    return paths


def built_from(text_name, modules):
    variant = re.compile(re.escape(text_name) + r"(__\w+|\$\w+)")
    return [name for name in modules if name == text_name or variant.fullmatch(name)]


def split(args):
    modules = read_modules(args.netlist)
    units = []
    for text_name in args.units:
        built = built_from(text_name, modules)
        if not built:
            print(f"units: no module of {text_name} in {args.netlist}", file=sys.stderr)
            return 1
        units.extend((name, text_name) for name in built)

    # Refuse a unit inside another, which would be laid out twice
    names = {name for name, _ in units}
    for name, _ in units:
        inner = names.intersection(below(name, modules))
        if inner:
            print(f"units: {name} holds the units {' '.join(sorted(inner))}", file=sys.stderr)
            return 1

    # Write each unit with the modules below it
    paths = paths_of(args.top, modules)
    with open(os.path.join(args.build_dir, "units.txt"), "w") as listing:
        for name, text_name in units:
            unit_dir = os.path.join(args.build_dir, name)
            os.makedirs(unit_dir, exist_ok=True)
            with open(os.path.join(unit_dir, "netlist.v"), "w") as handle:
                for inner in reversed(below(name, modules)):
                    handle.write(modules[inner] + "\n")
                handle.write(modules[name])
            places = paths.get(name, [])
            listing.write(f"{name} {text_name} {len(places)} {' '.join(places)}\n")
            print(f"units: {name} ({text_name}), {len(places)} places")
    return 0


def read_units(build_dir):
    path = os.path.join(build_dir, "units.txt")
    if not os.path.isfile(path):
        raise FileNotFoundError(f"missing {path}")
    with open(path) as handle:
        return [line.split()[0] for line in handle if line.strip()]


def plan(args):
    listing = os.path.join(args.pnr_dir, "layouts.txt")
    if os.path.exists(listing):
        os.remove(listing)
    status = 0
    units = {}
    for build in args.builds:
        try:
            units[build] = read_units(os.path.join(args.pnr_dir, build))
        except FileNotFoundError as error:
            print(f"units: {build} is not planned, {error}", file=sys.stderr)
            status = 1
    first = args.builds[0]
    first_units = set(units.get(first, []))
    jobs = []
    for build in units:
        for name in units[build]:
            unit_dir = os.path.join(args.pnr_dir, build, name)
            mark = os.path.join(unit_dir, "same_as")
            if os.path.exists(mark):
                os.remove(mark)
            netlist = os.path.join(unit_dir, "netlist.v")
            if build != first and name in first_units and \
                    filecmp.cmp(netlist, os.path.join(args.pnr_dir, first, name, "netlist.v"), shallow=False):
                with open(mark, "w") as handle:
                    handle.write(first + "\n")
                shutil.rmtree(os.path.join(unit_dir, "flow"), ignore_errors=True)
                print(f"units: {build} {name} is the netlist of {first}, laid out once")
                continue
            jobs.append((os.path.getsize(netlist), build, name))

    # Start the largest layouts first
    jobs.sort(key=lambda job: -job[0])
    with open(listing, "w") as handle:
        for _, build, name in jobs:
            handle.write(f"{build}-{name}\n")
    print(f"units: {len(jobs)} layouts planned")
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    split_parser = commands.add_parser("split", help="write each unit's netlist and the list units.txt")
    split_parser.add_argument("netlist")
    split_parser.add_argument("build_dir")
    split_parser.add_argument("--top", required=True)
    split_parser.add_argument("units", nargs="+", help="modules of the text")
    plan_parser = commands.add_parser("plan", help="lay out a unit that two builds share once, and list the layouts")
    plan_parser.add_argument("pnr_dir")
    plan_parser.add_argument("builds", nargs="+")
    args = parser.parse_args()
    return split(args) if args.command == "split" else plan(args)


if __name__ == "__main__":
    sys.exit(main())
