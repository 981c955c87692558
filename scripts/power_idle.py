#!/usr/bin/env python3
"""Idle enable figure: flop bits per clock net from Yosys, weighted by the share of
idle cycles in which each clock gate was open in simulation."""
import json
import re
import sys
from collections import defaultdict

TARGET = 0.05



# A flop's output net carries the names of every port it passes through. We prefer the
# register's own name, then an output port of the unit that holds it, and an input port last.
def name_rank(name):
    leaf = name.split(".")[-1].split("[")[0]
    if leaf.endswith("_q"):
        return 0
    if leaf.endswith("_o"):
        return 1
    if leaf.endswith("_i"):
        return 3
    return 2


def fail(message):
    print(f"power-idle: FAILED: {message}")
    sys.exit(1)


def flop_groups(json_path):
    design = json.load(open(json_path))
    tops = [m for m in design["modules"].values() if m.get("attributes", {}).get("top")]
    if len(tops) != 1:
        fail("no single top module in the Yosys netlist")
    top = tops[0]
    names = defaultdict(list)
    for name, net in top["netnames"].items():
        for bit in net["bits"]:
            names[bit].append((net.get("hide_name", 0), name))
    root = set(top["netnames"]["clk_i"]["bits"])
    gates = {}
    for name, net in top["netnames"].items():
        match = re.fullmatch(r"(.+)\.gclk_o", name)
        if match:
            gates[net["bits"][0]] = match.group(1)
    gated = defaultdict(int)
    ungated = defaultdict(int)
    for cell in top["cells"].values():
        conns = cell["connections"]
        if "CLK" not in conns or "Q" not in conns or "dff" not in cell["type"]:
            continue
        bits = len(conns["Q"])
        clock = conns["CLK"][0]
        candidates = names.get(conns["Q"][0], [(1, "?")])
        shown = min(candidates, key=lambda n: (n[0], name_rank(n[1]), -n[1].count("."), n[1]))[1]
        if clock in root:
            ungated[shown] += bits
        elif clock in gates:
            gated[gates[clock]] += bits
        else:
            fail(f"flop {shown} runs on a clock that is neither clk_i nor a gate output")
    if not gated and not ungated:
        fail("no flops found")
    return gated, ungated, set(gates.values())


def gate_shares(log_path, prefix):
    shares = {}
    window = None
    for line in open(log_path):
        if line.startswith("GATE "):
            fields = line.split()
            if len(fields) != 4:
                fail(f"unparsed line: {line.strip()}")
            path, enabled, cycles = fields[1], int(fields[2]), int(fields[3])
            if not path.startswith(prefix):
                continue
            path = path[len(prefix):]
            if not path.endswith(".u_mon"):
                fail(f"unparsed gate path: {path}")
            if cycles == 0:
                fail(f"gate {path} saw no cycle of the window")
            shares[path[:-len(".u_mon")]] = enabled / cycles
        elif line.startswith("WINDOW "):
            window = int(line.split()[1])
    if window is None:
        fail("the simulation log has no measurement window")
    if "TEST PASSED" not in open(log_path).read():
        fail("the idle simulation did not pass")
    return shares, window


def unit_of(path):
    return path.split(".")[0]


def main():
    json_path, log_path, prefix, report = sys.argv[1:5]
    gated, ungated, gate_names = flop_groups(json_path)
    shares, window = gate_shares(log_path, prefix)
    missing = sorted(gate_names - set(shares))
    if missing:
        fail(f"no simulation figure for gates {missing[:5]}")
    extra = sorted(set(shares) - gate_names)
    if extra:
        fail(f"gates in simulation but not in the netlist: {extra[:5]}")

    total = sum(gated.values()) + sum(ungated.values())
    enabled = sum(ungated.values()) + sum(bits * shares[g] for g, bits in gated.items())
    figure = enabled / total

    units = defaultdict(lambda: [0, 0, 0.0])
    for path, bits in ungated.items():
        units[unit_of(path)][0] += bits
        units[unit_of(path)][1] += bits
        units[unit_of(path)][2] += bits
    for path, bits in gated.items():
        units[unit_of(path)][0] += bits
        units[unit_of(path)][2] += bits * shares[path]

    out = []
    out.append(f"idle window: {window} cycles")
    out.append(f"flop bits: {total}, gated {sum(gated.values())} behind {len(gate_names)} gates")
    out.append(f"enabled flop bits per idle cycle: {enabled:.1f} = {100 * figure:.2f}% "
               f"(target under {100 * TARGET:.0f}%)")
    out.append("")
    out.append(f"{'unit':<12}{'flop bits':>10}{'ungated':>10}{'enabled/cycle':>15}")
    for unit, (bits, open_bits, active) in sorted(units.items(), key=lambda u: -u[1][2]):
        out.append(f"{unit:<12}{bits:>10}{open_bits:>10}{active:>15.1f}")
    out.append("")
    out.append("largest ungated flop groups per unit:")
    for unit, _ in sorted(units.items(), key=lambda u: -u[1][1]):
        groups = sorted((g for g in ungated.items() if unit_of(g[0]) == unit), key=lambda g: -g[1])
        for path, bits in groups[:5]:
            out.append(f"  {bits:>6}  {path}")
    out.append("")
    out.append("clock gates (flop bits, share of idle cycles open):")
    for path in sorted(gate_names):
        out.append(f"  {gated.get(path, 0):>6}  {shares[path]:>7.4f}  {path}")
    text = "\n".join(out)
    open(report, "w").write(text + "\n")
    print(text)
    if figure >= TARGET:
        print(f"power-idle: target missed ({100 * figure:.2f}% of flop bits enabled per idle cycle)")
        sys.exit(2)
    print("power-idle: PASSED")


if __name__ == "__main__":
    main()
