"""Glue of the kept modules: the own cells of the top or a parent, which lie in no unit."""

import collections
import gzip
import re

TOKEN = re.compile(r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*|\d+'[bBhHdDoO][0-9a-fA-FxXzZ_]+|\d+|/\*.*?\*/|//[^\n]*|\S",
                   re.DOTALL)
DECLARATIONS = ("input", "output", "inout", "wire")
PORT_DECLARATION = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s*)?(\\\S+|\w+)\s*;", re.MULTILINE)
LIBERTY_CELL = re.compile(r"\bcell\s*\(\s*\"?([\w$]+)\"?\s*\)")
LIBERTY_PIN = re.compile(r"\b(?:pin|bus)\s*\(\s*\"?([\w$]+)\"?\s*\)\s*\{[^{}]*?\bdirection\s*:\s*\"?(\w+)\"?",
                         re.DOTALL)


class NetlistError(Exception):
    pass


def plain(name):
    return name[1:] if name.startswith("\\") else name


def written(name):
    return f"\\{name} " if re.search(r"[^A-Za-z0-9_]", name) or name[0].isdigit() else name


def bit_text(bit):
    name, index = bit
    return written(name) if index is None else f"{written(name)}[{index}]"


class Module:
    """A module of a synthesized netlist, read statement by statement."""

    def __init__(self, name, text):
        self.name = name
        self.ports = []
        self.ranges = {}
        self.directions = {}
        self.instances = []
        self.parse(text)

    def parse(self, text):
        tokens = [token for token in TOKEN.findall(text) if not token.startswith(("/*", "//"))]
        position = 0
        statement = []
        while position < len(tokens):
            token = tokens[position]
            position += 1
            if token == ";":
                self.statement(statement)
                statement = []
            elif token == "endmodule" and not statement:
                break
            else:
                statement.append(token)
        if statement:
            raise NetlistError(f"module {self.name}: statement without an end: {' '.join(statement[:8])}")

    def statement(self, words):
        head = words[0]
        if head == "module":
            self.ports = [plain(word) for word in words[3:-1] if word != ","]
        elif head in DECLARATIONS:
            rest = words[1:]
            width = None
            if rest[0] == "[":
                width = (int(rest[1]), int(rest[3]))
                rest = rest[5:]
            for word in rest:
                if word != ",":
                    self.ranges[plain(word)] = width
                    if head != "wire":
                        self.directions[plain(word)] = head
        elif head in ("assign", "parameter", "defparam", "localparam") or "#" in words[:3]:
            raise NetlistError(f"module {self.name}: cannot cut a netlist with '{head}' statements")
        else:
            self.instances.append(self.instance(words))

    def instance(self, words):
        cell, name = words[0], plain(words[1])
        if words[2] != "(" or words[-1] != ")":
            raise NetlistError(f"module {self.name}: cannot read instance {name}")
        connections = []
        position = 3
        while position < len(words) - 1:
            if words[position] == ",":
                position += 1
                continue
            if words[position] != ".":
                raise NetlistError(f"module {self.name}: instance {name} has a connection by order")
            pin = plain(words[position + 1])
            if words[position + 2] != "(":
                raise NetlistError(f"module {self.name}: cannot read pin {pin} of {name}")
            depth = 1
            end = position + 3
            while depth:
                depth += {"(": 1, ")": -1}.get(words[end], 0)
                end += 1
            connections.append((pin, self.bits(words[position + 3:end - 1], name)))
            position = end
        return cell, name, connections

    def bits(self, words, instance):
        """Net bits of one connection, most significant first."""
        bits = []
        position = 0
        while position < len(words):
            word = words[position]
            if word in "{},":
                position += 1
            elif re.match(r"\d+'", word):
                raise NetlistError(f"module {self.name}: instance {instance} ties a pin to a constant")
            else:
                name = plain(word)
                if position + 1 < len(words) and words[position + 1] == "[":
                    if words[position + 3] == ":":
                        high, low = int(words[position + 2]), int(words[position + 4])
                        step = -1 if high >= low else 1
                        bits.extend((name, index) for index in range(high, low + step, step))
                        position += 6
                    else:
                        bits.append((name, int(words[position + 2])))
                        position += 4
                else:
                    width = self.ranges.get(name)
                    if width is None:
                        bits.append((name, None))
                    else:
                        step = -1 if width[0] >= width[1] else 1
                        bits.extend((name, index) for index in range(width[0], width[1] + step, step))
                    position += 1
        return bits


def port_widths(text):
    """Direction and range of each port of a module, from its declarations."""
    ports = {}
    for match in PORT_DECLARATION.finditer(text):
        width = None if match.group(2) is None else (int(match.group(2)), int(match.group(3)))
        ports[plain(match.group(4))] = (match.group(1), width)
    return ports


def pin_indices(width, count):
    if width is None:
        return [None] * count
    step = -1 if width[0] >= width[1] else 1
    indices = list(range(width[0], width[1] + step, step))
    if len(indices) != count:
        raise NetlistError(f"connection of {count} bits to a port of {len(indices)}")
    return indices


def read_liberty_directions(paths):
    directions = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt") as handle:
            text = handle.read()
        starts = [(match.start(), match.group(1)) for match in LIBERTY_CELL.finditer(text)]
        for number, (start, cell) in enumerate(starts):
            end = starts[number + 1][0] if number + 1 < len(starts) else len(text)
            pins = directions.setdefault(cell, {})
            for match in LIBERTY_PIN.finditer(text, start, end):
                pins[match.group(1)] = match.group(2)
    return directions


def leaf_cells(name, texts, counts):
    """Cells of a module and everything below it, counted by instance."""
    if name in counts:
        return counts[name]
    total = 0
    for cell, _ in instance_heads(texts[name]):
        total += leaf_cells(cell, texts, counts) if cell in texts else 1
    counts[name] = total
    return total


def instance_heads(text):
    """Cell and instance name of each instance, read from the statement heads alone."""
    heads = []
    for statement in text.split(";"):
        words = statement.split(None, 2)
        if len(words) >= 2 and words[0] not in DECLARATIONS + ("module", "endmodule", "assign"):
            heads.append((words[0], words[1]))
    return heads


def signal_name(text):
    name = re.sub(r"[^A-Za-z0-9_]+", "_", text).strip("_")
    return name if name and not name[0].isdigit() else "n_" + name


class Glue:
    """The own cells of one kept module, with the nets that leave them made ports."""

    def __init__(self, module, children, texts, cell_pins):
        self.parent = module
        self.name = f"{module.name}_glue"
        self.children = [instance for instance in module.instances if instance[0] in texts]
        self.cells = [instance for instance in module.instances if instance[0] not in texts]
        unknown = [cell for cell, _, _ in self.children if cell not in children]
        if unknown:
            raise NetlistError(f"{module.name} holds {sorted(set(unknown))}, which are neither units nor parents")
        self.cut(texts, cell_pins)

    def cut(self, texts, cell_pins):
        # Find which glue pins drive and read each net
        drivers = collections.defaultdict(list)
        readers = collections.defaultdict(list)
        for cell, name, connections in self.cells:
            if cell not in cell_pins:
                raise NetlistError(f"{self.parent.name}: no library cell {cell} for instance {name}")
            for pin, bits in connections:
                direction = cell_pins[cell].get(pin)
                if direction not in ("input", "output"):
                    raise NetlistError(f"{self.parent.name}: cell {cell} has no input or output pin {pin}")
                for bit in bits:
                    (drivers if direction == "output" else readers)[bit].append((name, pin))
        glue_nets = set(drivers) | set(readers)

        # Find the child pins on each net
        child_pins = collections.defaultdict(list)
        widths = {}
        for cell, name, connections in self.children:
            if cell not in widths:
                widths[cell] = port_widths(texts[cell])
            for pin, bits in connections:
                if pin not in widths[cell]:
                    raise NetlistError(f"{self.parent.name}: {cell} has no port {pin}")
                direction, width = widths[cell][pin]
                for bit, index in zip(bits, pin_indices(width, len(bits))):
                    child_pins[bit].append((name, pin, index, direction))

        # Make a port of every glue net that meets a child pin or a port of the module
        self.ports = {}
        for bit in sorted(glue_nets, key=bit_text):
            name, index = bit
            on_port = name in self.parent.directions
            pins = child_pins.get(bit, [])
            if not on_port and not pins:
                continue
            if len(drivers.get(bit, [])) > 1:
                raise NetlistError(f"{self.parent.name}: net {bit_text(bit)} has several drivers")
            direction = "output" if bit in drivers else "input"
            if on_port:
                key, key_index = name, index
            else:
                driving = [pin for pin in pins if pin[3] == "output"]
                instance, pin, key_index, _ = (driving or pins)[0]
                key = f"{instance}.{pin}"
            self.ports[bit] = (key, key_index, direction, pins)
        self.name_ports()

    def name_ports(self):
        """Give each port a name and range, keeping the bit numbers of the pin or port it stands for."""
        keyed = collections.defaultdict(list)
        for bit, (key, index, direction, _) in self.ports.items():
            keyed[(key, direction)].append((index, bit))
        both = {key for key, direction in keyed if (key, "input") in keyed and (key, "output") in keyed}
        self.port_names = {}
        self.declarations = []
        taken = set()
        for (key, direction), members in sorted(keyed.items()):
            base = signal_name(key) + ({"input": "_in", "output": "_out"}[direction] if key in both else "")
            runs = []
            for index, bit in sorted(members, key=lambda member: -1 if member[0] is None else member[0]):
                if index is not None and runs and runs[-1][-1][0] is not None and index == runs[-1][-1][0] + 1:
                    runs[-1].append((index, bit))
                else:
                    runs.append([(index, bit)])
            for run in runs:
                name = base if len(runs) == 1 else f"{base}_{run[0][0]}"
                width = None if run[0][0] is None else (run[-1][0], run[0][0])
                if name in taken:
                    raise NetlistError(f"{self.parent.name}: two glue ports named {name}")
                taken.add(name)
                self.declarations.append((direction, name, width))
                for index, bit in run:
                    self.port_names[bit] = (name, index)

    def references(self, place):
        """Each port bit with a pin of the block on its net: a child pin, or a port of the module at place."""
        for bit, (_, _, direction, pins) in sorted(self.ports.items(), key=lambda item: self.port_names[item[0]]):
            name, index = self.port_names[bit]
            port = name if index is None else f"{name}[{index}]"
            if bit[0] in self.parent.directions:
                pin_place = place or "-"
                pin = bit[0] if bit[1] is None else f"{bit[0]}[{bit[1]}]"
            else:
                instance, pin_name, pin_index, _ = pins[0]
                pin_place = f"{place}/{instance}" if place else instance
                pin = pin_name if pin_index is None else f"{pin_name}[{pin_index}]"
            yield port, direction, pin_place, pin

    def internal_name(self, bit, used):
        name, index = bit
        text = name if index is None else f"{name}_{index}_"
        while text in used:
            text += "_"
        used.add(text)
        return text

    def write(self, path):
        """The glue module alone."""
        names = {bit: port for bit, port in self.port_names.items()}
        used = {name for _, name, _ in self.declarations}
        wires = []
        for cell, _, connections in self.cells:
            for _, bits in connections:
                for bit in bits:
                    if bit not in names:
                        names[bit] = (self.internal_name(bit, used), None)
                        wires.append(names[bit][0])
        with open(path, "w") as handle:
            handle.write(f"module {self.name}({', '.join(written(name) for _, name, _ in self.declarations)});\n")
            for direction, name, width in self.declarations:
                span = "" if width is None else f"[{width[0]}:{width[1]}] "
                handle.write(f"  {direction} {span}{written(name)};\n")
            for wire in wires:
                handle.write(f"  wire {written(wire)};\n")
            for cell, name, connections in self.cells:
                pins = ",\n".join(f"    .{pin}({self.expression([names[bit] for bit in bits])})"
                                  for pin, bits in connections)
                handle.write(f"  {cell} {written(name)} (\n{pins}\n  );\n")
            handle.write("endmodule\n")

    @staticmethod
    def expression(bits):
        texts = [bit_text(bit) for bit in bits]
        return texts[0] if len(texts) == 1 else "{ " + ", ".join(texts) + " }"

    def write_parent(self, path):
        """The module again, with its child units and the glue as an instance in place of its own cells."""
        module = self.parent
        used = set()
        for _, _, connections in self.children:
            for _, bits in connections:
                used.update(name for name, _ in bits)
        used.update(name for name, _ in self.port_names)
        wires = sorted(name for name in used if name not in module.directions)
        by_port = collections.defaultdict(dict)
        for bit, (name, index) in self.port_names.items():
            by_port[name][index] = bit
        with open(path, "w") as handle:
            handle.write(f"module {written(module.name)}({', '.join(written(port) for port in module.ports)});\n")
            for port in module.ports:
                width = module.ranges[port]
                span = "" if width is None else f"[{width[0]}:{width[1]}] "
                handle.write(f"  {module.directions[port]} {span}{written(port)};\n")
            for wire in wires:
                width = module.ranges.get(wire)
                span = "" if width is None else f"[{width[0]}:{width[1]}] "
                handle.write(f"  wire {span}{written(wire)};\n")
            for cell, name, connections in self.children:
                pins = ",\n".join(f"    .{written(pin)}({self.expression(bits)})" for pin, bits in connections)
                handle.write(f"  {cell} {written(name)} (\n{pins}\n  );\n")
            pins = []
            for _, name, width in self.declarations:
                if width is None:
                    bits = [by_port[name][None]]
                else:
                    step = -1 if width[0] >= width[1] else 1
                    bits = [by_port[name][index] for index in range(width[0], width[1] + step, step)]
                pins.append(f"    .{written(name)}({self.expression(bits)})")
            handle.write(f"  {self.name} u_glue (\n" + ",\n".join(pins) + "\n  );\n")
            handle.write("endmodule\n")
