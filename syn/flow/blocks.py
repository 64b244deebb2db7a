#!/usr/bin/env python3
"""Hard decoder cell count by sub-block"""

import re
import sys
from collections import defaultdict
from pathlib import Path

OUTPUT_PINS = {"Y", "Q", "QN", "SN", "CON", "GCLK", "H", "L"}
STATE_CELL = re.compile(r"^(DFF|ASYNC_DFF|SDF|ICG)")
MACRO_CELL = re.compile(r"^fake")

# Modules whose every cell belongs to one sub-block
MODULE_BLOCKS = [
    (re.compile(r"ks_cshift"), "shifters"),
    (re.compile(r"ks_popcount|ks_hard_dec_weight"), "counters"),
    (re.compile(r"ks_fifo"), "FIFOs"),
    (re.compile(r"ks_hard_dec_load"), "loader"),
    (re.compile(r"ks_hard_dec_unload"), "unloader"),
    (re.compile(r"ks_hard_dec_map"), "column map fetch"),
    (re.compile(r"ks_ram_"), "RAM wrapper muxes"),
]

# Modules whose own cells are split by the fan-in cone of named registers or
# submodule inputs, in priority order; cells outside every cone take the
# module's default block. Yosys names a register that drives an output after
# the output, so both names are listed.
CONE_BLOCKS = {
    "ks_hard_dec_set": (
        "frame set control",
        [("syndrome banks", r"synd_q|synd_o", None)],
    ),
    "ks_hard_dec_core": (
        "core control",
        [
            ("delta bank", r"delta_q|delta_o", None),
            (
                "counters",
                r"unsat_q|x_new_q|x_wdata_o|differ_q|corrected_q|corrected_o|u_differ_count",
                None,
            ),
            ("syndrome row select", r"g_inverse", "data_i"),
        ],
    ),
    "ks_hard_dec": ("decoder control", []),
}

INSTANCE = re.compile(r"^\s*(\\\S+|[\w$]+)\s+(\\\S+|[\w$]+)\s*\((.*?)\);", re.S | re.M)
CONNECTION = re.compile(r"\.(\w+)\(\s*(.*?)\s*\)\s*(?:,|$)", re.S)
WIRE = re.compile(r"^\s*(?:wire|input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;", re.M)
ASSIGN = re.compile(r"^\s*assign\s+(.+?)\s*=\s*(.+?)\s*;", re.M)


def clean(name):
    return name.strip().lstrip("\\").strip()


def base_name(module):
    """Strip Yosys parameter mangling from a module name."""
    match = re.search(r"(ks_\w+?)(?:\\|\$|$)", module.replace("$paramod", ""))
    return match.group(1) if match else module


class Module:
    def __init__(self, name, body):
        self.name = name
        self.widths = {}
        for match in WIRE.finditer(body):
            if match.group(1) is not None:
                self.widths[clean(match.group(3))] = (int(match.group(1)), int(match.group(2)))
        self.cells = []
        for match in INSTANCE.finditer(body):
            kind, instance, connections = match.groups()
            if kind in ("module", "assign", "wire", "input", "output"):
                continue
            pins = {}
            for pin, value in CONNECTION.findall(connections):
                pins[pin] = self.bits(value)
            self.cells.append((clean(kind), clean(instance), pins))
        self.assigns = []
        for match in ASSIGN.finditer(body):
            left = self.bits(match.group(1))
            right = self.bits(match.group(2))
            if len(left) == len(right):
                self.assigns.extend(zip(left, right))

    def bits(self, value):
        value = value.strip()
        if value.startswith("{"):
            result = []
            for part in split_concat(value[1:-1]):
                result.extend(self.bits(part))
            return result
        if re.match(r"^\d+'[bhd]", value):
            return []
        name = clean(value)
        if name in self.widths and not name.endswith("]"):
            high, low = self.widths[name]
            step = -1 if high >= low else 1
            return [f"{name}[{i}]" for i in range(high, low + step, step)]
        return [name]


def split_concat(text):
    parts, depth, current = [], 0, ""
    for char in text:
        if char == "{":
            depth += 1
        elif char == "}":
            depth -= 1
        if char == "," and depth == 0:
            parts.append(current)
            current = ""
        else:
            current += char
    if current.strip():
        parts.append(current)
    return parts


def read_modules(path):
    text = Path(path).read_text(errors="replace")
    modules = {}
    for match in re.finditer(r"^module\s+(\S+?)\s*\(.*?\);(.*?)^endmodule", text, re.S | re.M):
        name = clean(match.group(1))
        modules[name] = Module(name, match.group(2))
    return modules


def own_blocks(module, default, groups):
    """Split a module's own cells between sub-blocks by register fan-in cones."""
    drivers = {}
    for index, (kind, _, pins) in enumerate(module.cells):
        if kind in ("module",) or STATE_CELL.match(kind) or MACRO_CELL.match(kind):
            continue
        for pin, nets in pins.items():
            if pin in OUTPUT_PINS:
                for net in nets:
                    drivers[net] = index
    aliases = dict(module.assigns)

    owner = {}
    for block, pattern, port in groups:
        regex = re.compile(pattern)
        frontier = []
        for index, (kind, instance, pins) in enumerate(module.cells):
            if not regex.search(instance):
                continue
            if port is None and STATE_CELL.match(kind):
                owner.setdefault(index, block)
                for pin, nets in pins.items():
                    if pin not in OUTPUT_PINS and pin != "CLK":
                        frontier.extend(nets)
            elif port is not None and port in pins:
                frontier.extend(pins[port])
        seen = set()
        while frontier:
            net = frontier.pop()
            while net in aliases and net not in drivers:
                net = aliases[net]
            if net in seen or net not in drivers:
                continue
            seen.add(net)
            index = drivers[net]
            if index in owner:
                continue
            owner[index] = block
            for pin, nets in module.cells[index][2].items():
                if pin not in OUTPUT_PINS:
                    frontier.extend(nets)

    counts = defaultdict(int)
    macros = defaultdict(int)
    children = []
    for index, (kind, instance, pins) in enumerate(module.cells):
        if MACRO_CELL.match(kind):
            macros[kind] += 1
        elif kind.startswith("$") or kind.startswith("ks_"):
            children.append(kind)
        else:
            counts[owner.get(index, default)] += 1
    return counts, macros, children


def main():
    netlist, top = sys.argv[1], sys.argv[2]
    modules = read_modules(netlist)
    if top not in modules:
        sys.exit(f"blocks: top {top} not in {netlist}")

    totals = defaultdict(int)
    macro_totals = defaultdict(int)
    instances = defaultdict(int)

    def walk(name, forced):
        module = modules[name]
        base = base_name(name)
        instances[base] += 1
        block = forced
        for pattern, fixed in MODULE_BLOCKS:
            if pattern.search(base):
                block = fixed
        if block is not None:
            counts, macros, children = own_blocks(module, block, [])
        elif base in CONE_BLOCKS:
            default, groups = CONE_BLOCKS[base]
            counts, macros, children = own_blocks(module, default, groups)
        else:
            counts, macros, children = own_blocks(module, f"other ({base})", [])
        for key, value in counts.items():
            totals[key] += value
        for key, value in macros.items():
            macro_totals[key] += value
        for child in children:
            if child not in modules:
                sys.exit(f"blocks: module {child} used in {name} is not in the netlist")
            walk(child, block)

    walk(top, None)
    cells = sum(totals.values())
    width = max(len(key) for key in totals)
    print(f"{'sub-block'.ljust(width)} | cells   | share")
    print(f"{'-' * width}-+---------+------")
    for key, value in sorted(totals.items(), key=lambda item: -item[1]):
        print(f"{key.ljust(width)} | {value:7,} | {100.0 * value / cells:4.1f}%")
    print(f"{'total'.ljust(width)} | {cells:7,} |")
    for key, value in sorted(macro_totals.items()):
        print(f"macros {key} x {value}")
    print("module instances: " + ", ".join(f"{k} x {v}" for k, v in sorted(instances.items())))


if __name__ == "__main__":
    main()
