#!/usr/bin/env python3
"""Split a synthesized netlist into its layout units and glue, and plan the layouts of the builds."""

import argparse
import filecmp
import os
import re
import shutil
import sys

import glue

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

    # Cut the own cells of the top and of each parent into glue units
    parents = [args.top]
    for text_name in args.parent:
        built = built_from(text_name, modules)
        if not built:
            print(f"units: no module of the parent {text_name} in {args.netlist}", file=sys.stderr)
            return 1
        parents.extend(built)
    try:
        cell_pins = glue.read_liberty_directions(args.lib)
        glues = cut_glue(args, modules, parents, names, paths, cell_pins)
    except (glue.NetlistError, OSError) as error:
        print(f"units: {error}", file=sys.stderr)
        return 1

    # Check that the units and the glue hold every cell of the block
    counts = {}
    whole = glue.leaf_cells(args.top, modules, counts)
    in_units = sum(glue.leaf_cells(name, modules, counts) * len(paths.get(name, [])) for name in names)
    in_glue = sum(len(part.cells) * max(1, len(paths.get(part.parent.name, []))) for part in glues)
    print(f"units: {whole} cells in {args.top}, {in_units} in units and {in_glue} in glue")
    if in_units + in_glue != whole:
        print(f"units: {whole - in_units - in_glue} cells lie in no unit and no glue", file=sys.stderr)
        return 1
    return 0


def cut_glue(args, modules, parents, units, paths, cell_pins):
    """Write each glue netlist, its parent with the glue as an instance, and the places of the glue ports."""
    kept = set(units) | set(parents)
    glues = []
    with open(os.path.join(args.build_dir, "units.txt"), "a") as listing, \
            open(os.path.join(args.build_dir, "glue_ports.txt"), "w") as references:
        for name in parents:
            module = glue.Module(name, modules[name])
            part = glue.Glue(module, kept, modules, cell_pins)
            if not part.cells:
                print(f"units: {name} has no cells of its own")
                continue
            glue_dir = os.path.join(args.build_dir, part.name)
            os.makedirs(glue_dir, exist_ok=True)
            part.write(os.path.join(glue_dir, "netlist.v"))
            part.write_parent(os.path.join(glue_dir, "parent.v"))
            for place in [""] if name == args.top else paths.get(name, []):
                for port, direction, pin_place, pin in part.references(place):
                    references.write(f"{part.name} {port} {direction} {pin_place} {pin}\n")
            listing.write(f"{part.name} {name} 0\n")
            print(f"units: {part.name}, {len(part.cells)} cells and {len(part.ports)} port bits of {name}")
            glues.append(part)
    return glues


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
    split_parser = commands.add_parser("split", help="write each unit's and glue's netlist and the list units.txt")
    split_parser.add_argument("netlist")
    split_parser.add_argument("build_dir")
    split_parser.add_argument("--top", required=True)
    split_parser.add_argument("--parent", action="append", default=[], help="kept module that holds units")
    split_parser.add_argument("--lib", action="append", default=[], help="cell library, for the pin directions")
    split_parser.add_argument("units", nargs="+", help="modules of the text")
    plan_parser = commands.add_parser("plan", help="lay out a unit that two builds share once, and list the layouts")
    plan_parser.add_argument("pnr_dir")
    plan_parser.add_argument("builds", nargs="+")
    args = parser.parse_args()
    return split(args) if args.command == "split" else plan(args)


if __name__ == "__main__":
    sys.exit(main())
