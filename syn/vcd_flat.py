#!/usr/bin/env python3
"""Rescale an RTL VCD to the 3.0 ns clock and flatten it to the synthesised names."""

import argparse
import re
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("source")
    parser.add_argument("target")
    parser.add_argument("--scope", required=True, help="dotted scope of the adapter, e.g. TOP.lfa_power_tb.u_tb")
    parser.add_argument("--top", default="lfa_top")
    parser.add_argument("--sim-period", type=int, required=True, help="clock period in VCD time units")
    parser.add_argument("--period", type=int, required=True, help="target clock period in VCD time units")
    args = parser.parse_args()

    wanted = args.scope.split(".")
    stack = []
    kept = {}
    declared = set()
    var_pattern = re.compile(r"\$var\s+(\S+)\s+(\d+)\s+(\S+)\s+(\S+)\s*(\[[^\]]*\])?\s*\$end")

    with open(args.source) as source, open(args.target, "w") as target:
        # Header
        # The synthesised netlist is flat, so every signal below the adapter is renamed to its
        # dotted path in one scope named after the top module.
        header = []
        for line in source:
            text = line.strip()
            if text.startswith("$timescale"):
                while "$end" not in text:
                    text += " " + next(source).strip()
                header.append(text + "\n")
            elif text.startswith("$scope"):
                stack.append(text.split()[2])
            elif text.startswith("$upscope"):
                stack.pop()
            elif text.startswith("$var"):
                match = var_pattern.match(text)
                if not match or stack[: len(wanted)] != wanted:
                    continue
                kind, width, code, name, index = match.groups()
                path = ".".join(stack[len(wanted):] + [name])
                if (code, path) in declared:
                    continue
                declared.add((code, path))
                kept[code] = True
                index = " " + index if index else ""
                header.append(f"$var {kind} {width} {code} {path}{index} $end\n")
            elif text.startswith("$enddefinitions"):
                break
        if not kept:
            sys.exit(f"vcd_flat: no signal found below {args.scope}")
        target.write(header[0] if header and header[0].startswith("$timescale") else "")
        target.write(f"$scope module {args.top} $end\n")
        target.writelines(line for line in header if line.startswith("$var"))
        target.write("$upscope $end\n$enddefinitions $end\n")

        # Value changes
        # Times are scaled by period / sim_period, which keeps every edge on the same cycle
        # and gives OpenSTA transition densities at the real clock rate.
        first = None
        for line in source:
            if line.startswith("#"):
                time = int(line[1:])
                if first is None:
                    first = time
                target.write(f"#{(time - first) * args.period // args.sim_period}\n")
            elif line.startswith(("b", "r")):
                value, code = line.split()
                if code in kept:
                    target.write(line)
            elif line[:1] in "01xzXZ" and len(line) > 1:
                if line[1:].strip() in kept:
                    target.write(line)
            elif line.startswith("$"):
                target.write(line)


if __name__ == "__main__":
    main()
