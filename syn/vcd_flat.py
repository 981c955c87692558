#!/usr/bin/env python3
"""Map an RTL VCD of one adapter onto the pins of the flat synthesised netlist."""

import argparse
import gzip
import re
import sys
from pathlib import Path

FLOP_SUFFIX = re.compile(r"\$_[A-Z0-9_]+_$")
INSTANCE = re.compile(r"^\s+([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
CONNECTION = re.compile(r"^\s+\.(\w+)\((.*)\),?$")
PORT = re.compile(r"^\s+(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|[\w$]+)\s*;")
NET_TERM = re.compile(r"\\(\S+)\s*(?:\[(\d+)\])?"
                      r"|([A-Za-z_][\w$]*)\s*(?:\[(\d+)\])?"
                      r"|(\d+)'[bhd][0-9a-fA-FxXzZ_]+"
                      r"|[{},\s]+")
VAR = re.compile(r"\$var\s+\S+\s+(\d+)\s+(\S+)\s+(\S+)\s*(?:\[(-?\d+)(?::(-?\d+))?\])?\s*\$end")


class MapError(Exception):
    pass


def open_text(path):
    return gzip.open(path, "rt") if str(path).endswith(".gz") else open(path)


def read_liberty(paths):
    """Output pins of each cell (None if scalar, (from, to) for a bus) and the stateful cells."""
    outputs = {}
    sequential = set()
    for path in paths:
        bus_types = {}
        cell = None
        pin = None
        bus_type = None
        type_name = None
        bit_from = None
        with open_text(path) as text:
            for line in text:
                line = line.strip()
                match = re.match(r"(cell|pin|bus|type)\s*\(\s*\"?([^\"\)\s]+)\"?\s*\)", line)
                if match:
                    kind, name = match.groups()
                    if kind == "cell":
                        cell = name
                        outputs.setdefault(cell, {})
                        pin = None
                    elif kind == "type":
                        type_name = name
                    else:
                        pin = (kind, name)
                        bus_type = None
                    continue
                if line.startswith(("ff (", "ff(", "latch (", "latch(")) and cell:
                    sequential.add(cell)
                elif line.startswith("bit_from") and type_name:
                    bit_from = int(line.split(":")[1].strip(" ;"))
                elif line.startswith("bit_to") and type_name:
                    bus_types[type_name] = (bit_from, int(line.split(":")[1].strip(" ;")))
                    type_name = None
                elif line.startswith("bus_type") and pin:
                    bus_type = line.split(":")[1].strip(" ;\"")
                elif line.startswith("direction") and pin and cell:
                    if "output" in line:
                        kind, name = pin
                        outputs[cell][name] = bus_types.get(bus_type) if kind == "bus" else None
                        if kind == "bus" and bus_type not in bus_types:
                            raise MapError(f"{path}: bus {name} of {cell} has no known type")
                    pin = None
    if not outputs:
        raise MapError("no cell found in the liberty files")
    return outputs, sequential


def sta_name(verilog_name):
    """Instance or net name as OpenSTA spells it: no Verilog escape, brackets escaped."""
    if verilog_name.startswith("\\"):
        return re.sub(r"([\[\]/\\])", r"\\\1", verilog_name[1:].rstrip())
    return verilog_name


def net_terms(expression):
    """Bit names of a connection, most significant first; None for a constant or anonymous bit."""
    terms = []
    position = 0
    while position < len(expression):
        match = NET_TERM.match(expression, position)
        if not match or match.end() == position:
            raise MapError(f"unparsed connection {expression[position:position + 60]!r}")
        position = match.end()
        escaped, escaped_bit, plain, plain_bit, constant = match.groups()
        if constant:
            terms.extend([None] * int(constant))
        elif escaped:
            terms.append(escaped + (f"[{escaped_bit}]" if escaped_bit is not None else ""))
        elif plain is None:
            continue
        elif plain.startswith("_") and plain.endswith("_") and plain[1:-1].isdigit():
            terms.append(None)
        else:
            terms.append(plain + (f"[{plain_bit}]" if plain_bit is not None else ""))
    return terms


def read_netlist(path, top, outputs, sequential):
    """Targets keyed by RTL bit name: flop outputs, drivers of named nets and top ports."""
    flops = {}
    drivers = {}
    ports = {}
    flop_names = set()
    in_top = False
    instance = None
    with open_text(path) as text:
        for line in text:
            if not in_top:
                in_top = line.startswith(f"module {top}(")
                continue
            if line.startswith("endmodule"):
                break
            if instance is None:
                match = PORT.match(line)
                if match:
                    _, msb, lsb, name = match.groups()
                    name = sta_name(name)
                    if msb is None:
                        ports[name] = name
                    else:
                        for bit in range(min(int(msb), int(lsb)), max(int(msb), int(lsb)) + 1):
                            ports[f"{name}[{bit}]"] = f"{name}[{bit}]"
                    continue
                match = INSTANCE.match(line)
                if match and match.group(1) in outputs:
                    cell, name = match.groups()
                    instance = (cell, sta_name(name), name.lstrip("\\").rstrip())
                continue
            if line.strip() == ");":
                instance = None
                continue
            match = CONNECTION.match(line)
            if not match:
                continue
            cell, name, raw_name = instance
            pin, expression = match.groups()
            if pin not in outputs[cell]:
                continue
            bus = outputs[cell][pin]
            if bus is None:
                pins = [f"{name}/{pin}"]
            else:
                high, low = bus
                step = -1 if high >= low else 1
                pins = [f"{name}/{pin}[{bit}]" for bit in range(high, low + step, step)]
            terms = net_terms(expression)
            if len(terms) != len(pins):
                raise MapError(f"{raw_name}: {len(terms)} bits on {len(pins)} pins of {pin}")

            # A flop takes the name of the register it holds, so its output carries that
            # register's value, inverted on QN.
            if cell in sequential and pin.startswith("Q"):
                key = FLOP_SUFFIX.sub("", raw_name)
                flops.setdefault(key, []).append((pins[0], pin.startswith("QN")))
                flop_names.add(name)
            for term, target in zip(terms, pins):
                if term is not None and not term.startswith("$"):
                    drivers.setdefault(term, target)
    if not in_top:
        raise MapError(f"no module {top} in {path}")
    if not flop_names:
        raise MapError(f"no flop found in {path}")
    return flops, drivers, ports, len(flop_names)


def bit_keys(name, width, left, right):
    """RTL bit names of a VCD variable, by bit position from the least significant end."""
    if left is None:
        return [[name]] if width == 1 else [[f"{name}[{bit}]"] for bit in range(width)]
    left = int(left)
    right = int(right) if right is not None else left
    step = -1 if left >= right else 1
    keys = []
    for position in range(width):
        index = right - step * position
        keys.append([f"{name}[{index}]"] + ([name] if width == 1 else []))
    return keys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("source", help="VCD of the RTL simulation")
    parser.add_argument("target", help="VCD of netlist pins for OpenSTA read_vcd")
    parser.add_argument("--scope", required=True, help="dotted scope of the adapter in the source")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--liberty", nargs="+", required=True)
    parser.add_argument("--top", default="lfa_top")
    parser.add_argument("--sim-period", type=int, required=True,
                        help="clock period in source time units")
    parser.add_argument("--period", type=int, required=True,
                        help="clock period in target time units")
    parser.add_argument("--unmapped", help="file that lists the flops left without activity")
    args = parser.parse_args()

    try:
        outputs, sequential = read_liberty(args.liberty)
        flops, drivers, ports, flop_count = read_netlist(args.netlist, args.top, outputs,
                                                         sequential)
    except MapError as error:
        sys.exit(f"vcd_flat: {error}")

    wanted = args.scope.split(".")
    stack = []
    taps = {}
    targets = {}
    found_flops = set()

    def tap(code, position, pin, invert):
        if pin in targets:
            return
        targets[pin] = (len(targets), invert)
        taps.setdefault(code, {}).setdefault(position, []).append(targets[pin])

    with open(args.source) as source:
        # Variables
        # Flop outputs are placed first, so that a register keeps its own flop even where a
        # named net of the same value drives other pins.
        variables = []
        timescale = None
        for line in source:
            text = line.strip()
            if text.startswith("$scope"):
                stack.append(text.split()[2])
            elif text.startswith("$upscope"):
                stack.pop()
            elif text.startswith("$var"):
                while "$end" not in text:
                    text += " " + next(source).strip()
                if stack[: len(wanted)] != wanted:
                    continue
                match = VAR.match(text)
                if not match:
                    sys.exit(f"vcd_flat: unparsed line {text!r}")
                width, code, name, left, right = match.groups()
                path = ".".join(stack[len(wanted):] + [name])
                variables.append((code, bit_keys(path, int(width), left, right)))
            elif text.startswith("$timescale"):
                while "$end" not in text:
                    text += " " + next(source).strip()
                timescale = text
            elif text.startswith("$enddefinitions"):
                break
        if timescale is None:
            sys.exit("vcd_flat: the source has no timescale")
        if not variables:
            sys.exit(f"vcd_flat: no signal found below {args.scope}")
        for table in (flops, drivers, ports):
            for code, keys in variables:
                for position, names in enumerate(keys):
                    for key in names:
                        if key in table:
                            entries = table[key] if table is flops else [(table[key], False)]
                            for pin, invert in entries:
                                tap(code, position, pin, invert)
                            if table is flops:
                                found_flops.add(key)
                            break

        with open(args.target, "w") as target:
            target.write(timescale + "\n")
            target.write(f"$scope module {args.top} $end\n")
            for pin, (number, _) in targets.items():
                target.write(f"$var wire 1 n{number} {pin} $end\n")
            target.write("$upscope $end\n$enddefinitions $end\n")

            # Value changes
            # Times are scaled by period / sim_period, which keeps every edge in its cycle and
            # gives OpenSTA transition densities at the real clock rate. Only the bits that
            # change are written.
            values = {}
            first = None
            for line in source:
                kind = line[0]
                if kind == "#":
                    time = int(line[1:])
                    if first is None:
                        first = time
                    target.write(f"#{(time - first) * args.period // args.sim_period}\n")
                    continue
                if kind in "bB":
                    value, code = line[1:].split()
                elif kind in "01xXzZ":
                    value, code = kind, line[1:].strip()
                else:
                    continue
                positions = taps.get(code)
                if positions is None:
                    continue
                if any(char in value for char in "xXzZ"):
                    new = int(value.replace("x", "0").replace("X", "0").replace("z", "0")
                              .replace("Z", "0"), 2)
                else:
                    new = int(value, 2)
                old = values.get(code)
                values[code] = new
                if old is None:
                    changed = list(positions)
                else:
                    difference = old ^ new
                    changed = []
                    while difference:
                        low = difference & -difference
                        changed.append(low.bit_length() - 1)
                        difference ^= low
                for position in changed:
                    entries = positions.get(position)
                    if entries:
                        bit = (new >> position) & 1
                        for number, invert in entries:
                            target.write(f"{bit ^ invert}n{number}\n")

    unmapped = sorted(set(flops) - found_flops)
    if not found_flops:
        sys.exit("vcd_flat: no register of the netlist is in the RTL trace")
    if args.unmapped:
        Path(args.unmapped).write_text("".join(f"{name}\n" for name in unmapped))
    mapped = sum(len(flops[key]) for key in found_flops)
    print(f"vcd_flat: {len(targets)} pins mapped, {mapped} of {flop_count} flop and latch outputs, "
          f"{len(unmapped)} register names not in the RTL trace")


if __name__ == "__main__":
    main()
