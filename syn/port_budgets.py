#!/usr/bin/env python3
"""Port budgets between units from the structure of the unit netlists."""

import argparse
import gzip
import math
import re
import sys
from collections import defaultdict
from pathlib import Path

UNITS = [
    "gob_ingress", "gob_hazard", "gob_ordtab", "gob_level", "gob_side", "gob_conflate",
    "gob_far", "gob_recenter", "gob_snap", "gob_csr",
]
BLOCK_PORTS = re.compile(r"^(rst_n|s_axis_\w+|m_axis_\w+|s_axil_\w+|irq)$")
CLOCK = "clk"
STAGES = 14
PASS_CELLS = ("BUF", "INV", "HB")
SEQUENTIAL_CELLS = ("DFF", "DHL", "DLL", "SDF", "ICG", "ASYNC", "fakeregfile", "fakeram")


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", default="rtl/top/gob_top.sv")
    parser.add_argument("--netlists", default="build/pnr", help="folder of UNIT/synth/UNIT.v")
    parser.add_argument("--liberty", required=True, help="folder of the cell libraries")
    parser.add_argument("--units", nargs="+", default=UNITS)
    parser.add_argument("--out", default="syn/port_budgets.tcl")
    parser.add_argument("--period", type=float, default=2350.0)
    parser.add_argument("--wire", type=float, default=0.10, help="share of each crossing")
    parser.add_argument("--register", type=float, default=0.10, help="share of a register end")
    parser.add_argument("--block", type=float, default=0.30, help="share beyond a block port")
    return parser.parse_args()


# Read pin directions and sequential cells from the libraries
def read_liberty(folder):
    outputs = {}
    sequential = set()
    files = sorted(Path(folder).glob("*RVT_SS*.lib*")) + sorted(Path(folder).glob("fakeregfile*.lib"))
    for path in files:
        opener = gzip.open if path.suffix == ".gz" else open
        with opener(path, "rt") as handle:
            cell = None
            pin = None
            for line in handle:
                match = re.match(r"\s*cell\s*\(\s*\"?(\w+)\"?\s*\)", line)
                if match:
                    cell = match.group(1)
                    outputs.setdefault(cell, set())
                    continue
                match = re.match(r"\s*(pin|bus)\s*\(\s*\"?(\w+)\"?\s*\)", line)
                if match:
                    pin = match.group(2)
                    continue
                if cell and re.match(r"\s*(ff|latch|statetable|memory)\s*\(", line):
                    sequential.add(cell)
                if cell and pin and re.match(r"\s*direction\s*:\s*\"?output", line):
                    outputs[cell].add(pin)
    return outputs, sequential


# Map each unit's interface ports to the top-level buses and signals
def read_top(path):
    text = Path(path).read_text()
    units = {}
    for match in re.finditer(r"\b(gob_\w+)\s*(?:#\s*\((?:[^()]|\([^()]*\))*\))?\s*u_\w+\s*\(((?:[^()]|\([^()]*\))*)\);",
                             text):
        module, body = match.group(1), match.group(2)
        if module not in UNITS:
            continue
        ports = {}
        for port, expr in re.findall(r"\.(\w+)\s*\(\s*([\w.]+)\s*\)", body):
            if "." in expr:
                ports[port] = expr.split(".")[0]
            elif expr.endswith("init_done"):
                ports[port] = "init_done"
            else:
                ports[port] = expr
        units[module] = ports
    return units


def net_name(token):
    token = token.strip()
    if token.startswith("\\"):
        match = re.match(r"\\(\S+)\s*(\[\d+\])?", token)
        return match.group(1) + (match.group(2) or "")
    return token


def split_expr(expr):
    expr = expr.strip()
    if expr.startswith("{"):
        return [net_name(part) for part in expr[1:-1].split(",") if part.strip()]
    return [net_name(expr)] if expr else []


# Read one unit netlist as a graph of nets
class Netlist:
    def __init__(self, path, outputs, sequential):
        text = Path(path).read_text()
        self.inputs = {}
        self.outputs = {}
        for direction, width, name in re.findall(
                r"^\s*(input|output)\s*(\[\d+:\d+\])?\s*(\\\S+|\w+)\s*;", text, re.M):
            name = name.lstrip("\\")
            bits = [name]
            if width:
                high, low = (int(value) for value in width[1:-1].split(":"))
                bits = [f"{name}[{bit}]" for bit in range(low, high + 1)]
            target = self.inputs if direction == "input" else self.outputs
            target[name] = bits
        self.fanout = defaultdict(list)
        self.fanin = defaultdict(list)
        self.sources = set()
        self.sinks = set()
        body_pattern = re.compile(r"^\s*(\w+)\s+(\\\S+|[^\s(]+)\s*\((.*?)\);", re.M | re.S)
        for cell, _, body in body_pattern.findall(text):
            if cell in ("module", "input", "output", "wire", "assign"):
                continue
            pins = {}
            for pin, expr in re.findall(r"\.(\w+)\s*\(((?:\{[^}]*\})|[^()]*)\)", body):
                pins[pin] = split_expr(expr)
            out_pins = outputs.get(cell)
            if out_pins is None:
                out_pins = {pin for pin in pins if pin.endswith("_out")}
            is_sequential = cell in sequential or cell not in outputs or cell.startswith(SEQUENTIAL_CELLS)
            driven = [net for pin in pins if pin in out_pins for net in pins[pin]]
            driving = [net for pin in pins if pin not in out_pins for net in pins[pin]]
            if is_sequential:
                self.sources.update(driven)
                self.sinks.update(driving)
                continue
            passing = cell.startswith(PASS_CELLS)
            for source in driving:
                for target in driven:
                    self.fanout[source].append((target, passing))
                    self.fanin[target].append((source, passing))
            if not driving:
                self.sources.update(driven)
        for left, right in re.findall(r"^\s*assign\s+(.+?)\s*=\s*(.+?)\s*;", text, re.M):
            for target, source in zip(split_expr(left), split_expr(right)):
                self.fanout[source].append((target, True))
                self.fanin[target].append((source, True))


# Sort every port bit into groups of one interface field, or one slot of the pipeline
def group_of(port, bit_name, width, units_ports):
    prefix = port.split(".")[0]
    field = port[len(prefix):]
    bus = units_ports.get(prefix, prefix)
    if port == "pipe.s":
        bit = int(bit_name[bit_name.rindex("[") + 1:-1])
        slot_bits = width // STAGES
        return f"{bus}.s{STAGES - bit // slot_bits}"
    return bus + field


def analyse(netlist, units_ports):
    """Logic levels behind each output, ahead of each input and through the unit, by group."""
    port_group = {}
    group_ports = defaultdict(set)
    for table in (netlist.inputs, netlist.outputs):
        for port, bits in table.items():
            for bit in bits:
                group = port_group.setdefault(bit, group_of(port, bit, len(bits), units_ports))
                group_ports[group].add((port, bit))
    input_bits = {bit for port, bits in netlist.inputs.items() if port != CLOCK for bit in bits}
    output_bits = {bit for bits in netlist.outputs.values() for bit in bits}

    # Order the nets along the logic
    indegree = defaultdict(int)
    for net, targets in netlist.fanout.items():
        for target, _ in targets:
            indegree[target] += 1
    nets = set(netlist.fanout) | set(netlist.fanin) | input_bits | output_bits
    order = [net for net in nets if indegree[net] == 0]
    for net in order:
        for target, _ in netlist.fanout.get(net, []):
            indegree[target] -= 1
            if indegree[target] == 0:
                order.append(target)
    if len(order) != len(nets):
        sys.exit("port_budgets: the netlist has a combinational loop")

    # Count a level for every gate, and for each factor of four in the fanout of a net
    # Synthesis leaves most wide selects as one gate driving every mux, and layout turns each
    # into a buffer tree.
    def tree_levels(net):
        loads = len(netlist.fanout.get(net, ()))
        return max(0, math.ceil(math.log(loads, 4)) - 1) if loads > 4 else 0

    # Count the levels from registers and from each input group to every net
    from_register = {net: 0 for net in netlist.sources}
    from_input = {bit: {port_group[bit]: 0} for bit in input_bits}
    for net in order:
        register_levels = from_register.get(net)
        input_levels = from_input.get(net)
        tree = tree_levels(net)
        for target, passing in netlist.fanout.get(net, []):
            step = (0 if passing else 1) + tree
            if register_levels is not None:
                from_register[target] = max(from_register.get(target, -1), register_levels + step)
            if input_levels:
                reached = from_input.setdefault(target, {})
                for group, levels in input_levels.items():
                    if reached.get(group, -1) < levels + step:
                        reached[group] = levels + step

    # Count the levels from every net to a register
    to_register = {net: 0 for net in netlist.sinks}
    for net in reversed(order):
        tree = tree_levels(net)
        for target, passing in netlist.fanout.get(net, []):
            if target in to_register:
                step = (0 if passing else 1) + tree
                to_register[net] = max(to_register.get(net, -1), to_register[target] + step)

    driver = {}
    taker = {}
    through = defaultdict(dict)
    for bit in output_bits:
        group = port_group[bit]
        driver[group] = max(driver.get(group, -1), from_register.get(bit, -1))
        for source, levels in from_input.get(bit, {}).items():
            if source != group:
                through[source][group] = max(through[source].get(group, 0), levels)
    for bit in input_bits:
        group = port_group[bit]
        taker[group] = max(taker.get(group, -1), to_register.get(bit, -1))
    return driver, taker, through, group_ports


def main():
    args = parse_args()
    period = args.period
    wire = args.wire * period
    register = args.register * period
    block = args.block * period

    outputs, sequential = read_liberty(args.liberty)
    top = read_top(args.top)
    drivers = defaultdict(list)
    takers = defaultdict(list)
    edges = defaultdict(set)
    names = defaultdict(set)
    for unit in args.units:
        path = Path(args.netlists) / unit / "synth" / f"{unit}.v"
        if not path.exists():
            sys.exit(f"port_budgets: {path} is missing; synthesize every unit first")
        print(f"port_budgets: reading {unit}")
        netlist = Netlist(path, outputs, sequential)
        driver, taker, through, group_ports = analyse(netlist, top.get(unit, {}))
        for group, levels in driver.items():
            drivers[group].append((unit, levels))
        for group, levels in taker.items():
            takers[group].append((unit, levels))
        for source, targets in through.items():
            for target, levels in targets.items():
                edges[source].add((target, unit, max(levels, 1)))
        for group, ports in group_ports.items():
            names[group].update(ports)

    # Order the groups along the paths through units
    order = []
    state = {}

    def visit(group, trail):
        if state.get(group) == "done":
            return
        if state.get(group) == "open":
            sys.exit("port_budgets: paths through units form a loop: " + " -> ".join(trail + [group]))
        state[group] = "open"
        for target, _, _ in edges.get(group, ()):
            visit(target, trail + [group])
        state[group] = "done"
        order.append(group)

    groups = sorted(set(drivers) | set(takers))
    for group in groups:
        visit(group, [])
    order.reverse()

    def block_group(group):
        return BLOCK_PORTS.match(group) is not None or group == CLOCK

    # Time needed before and after each group, at a given time per level of logic
    def before_after(per_level):
        before = {}
        for group in order:
            value = before.get(group, 0.0)
            if block_group(group):
                value = block
            for _, levels in drivers.get(group, []):
                if levels >= 0:
                    value = max(value, register + levels * per_level + wire)
            before[group] = value
            for target, _, levels in edges.get(group, ()):
                before[target] = max(before.get(target, 0.0), value + levels * per_level + wire)
        after = {}
        for group in reversed(order):
            value = 0.0
            if block_group(group) and group in drivers:
                value = block - wire
            for _, levels in takers.get(group, []):
                if levels >= 0:
                    value = max(value, levels * per_level + register)
            for target, _, levels in edges.get(group, ()):
                value = max(value, levels * per_level + wire + after[target])
            after[group] = value
        return before, after

    # Find the largest time per level on the tightest path through each group
    arrival = {}
    critical = {}
    for group in groups:
        if block_group(group):
            continue
        low, high = 0.0, period
        for _ in range(50):
            middle = (low + high) / 2
            before, after = before_after(middle)
            if before[group] + after[group] <= period:
                low = middle
            else:
                high = middle
        before, _ = before_after(low)
        critical[group] = low
        arrival[group] = before[group]

    # Write the table, one row per port bit range
    rows = []
    for group in sorted(arrival):
        ports = defaultdict(list)
        for port, bit in names[group]:
            match = re.search(r"\[(\d+)\]$", bit)
            ports[port].append(int(match.group(1)) if match else -1)
        for port, bits in sorted(ports.items()):
            bits.sort()
            start = previous = bits[0]
            for bit in bits[1:] + [None]:
                if bit is not None and bit == previous + 1:
                    previous = bit
                    continue
                rows.append((port, start, previous, arrival[group]))
                if bit is not None:
                    start = previous = bit
    rows = sorted(set(rows))

    lines = [
        "# Port budgets between units",
        "",
        "# Generated by syn/port_budgets.py from the unit netlists of make pnr; do not edit by hand.",
        f"# Period {period:g} ps, {args.register:.0%} for a register end, {args.wire:.0%} for each "
        f"crossing and {args.block:.0%} beyond a block port,",
        "# with the rest shared by the levels of logic on the tightest path through each port.",
        f"set port_budget_period {period:g}",
        f"set port_budget_wire {wire:g}",
        "set port_budget_arrivals {",
    ]
    for port, low, high, value in rows:
        lines.append(f"  {{{port} {low} {high} {value:.1f}}}")
    lines.append("}")
    Path(args.out).write_text("\n".join(lines) + "\n")

    # Report the share of every unit on each path through it
    print("port_budgets: paths through units, with their levels and the unit's share in ps")
    for source in sorted(edges):
        for target, unit, levels in sorted(edges[source]):
            start = arrival.get(source, block)
            end = arrival.get(target, period - block + wire)
            print(f"  {unit:13s} {source} -> {target}: {levels} levels, {end - start - wire:.1f}")
    print("port_budgets: arrival of each group in ps, the time per level of its tightest path, "
          "and the levels behind it and ahead of it in each unit")
    for group in sorted(arrival):
        behind = ",".join(f"{unit}:{levels}" for unit, levels in drivers.get(group, []))
        ahead = ",".join(f"{unit}:{levels}" for unit, levels in takers.get(group, []))
        print(f"  {group:34s} {arrival[group]:8.1f} {critical[group]:7.1f}  from {behind}  to {ahead}")
    print(f"port_budgets: wrote {len(rows)} rows to {args.out}")


if __name__ == "__main__":
    main()
