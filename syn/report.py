#!/usr/bin/env python3
"""Print the synthesis, timing and power figures of the large build from the OpenSTA reports."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
LOADS = ("idle", "full")
PATHS_SHOWN = 5


class ReportError(Exception):
    pass


def read(directory, name):
    path = directory / name
    if not path.is_file() or path.stat().st_size == 0:
        raise ReportError(f"{name} is missing or empty")
    return path.read_text()


def field(text, pattern, name, source):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise ReportError(f"{source} has no {name}")
    return match.group(1)


def worst_paths(text, name):
    rows = []
    after_rule = False
    for line in text.splitlines():
        if line.startswith("---"):
            after_rule = True
            continue
        tokens = line.split()
        if not after_rule or len(tokens) < 3:
            continue
        names = [token for token in tokens[:-1] if not token.startswith("(")]
        try:
            rows.append((names[0], names[1], float(tokens[-1])))
        except (IndexError, ValueError):
            continue
    if not rows:
        raise ReportError(f"{name} lists no path")
    return rows


def power_group(text, group, name):
    match = re.search(rf"^{group}\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)", text, re.MULTILINE)
    if not match:
        raise ReportError(f"{name} has no {group} line")
    try:
        return [float(value) for value in match.groups()]
    except ValueError:
        raise ReportError(f"{name} has an unparsed {group} line") from None


def annotated(text, name, minimum):
    """Share of flop outputs that took their activity from the VCD."""
    flops = int(field(text, r"^flop_outputs (\d+)$", "flop output count", name))
    from_vcd = int(field(text, r"^flop_outputs_vcd (\d+)$", "count of annotated flop outputs",
                         name))
    pins = int(field(text, r"^vcd\s+(\d+)$", "VCD pin count", name))
    if flops == 0:
        raise ReportError(f"{name} counts no flop output")
    share = 100.0 * from_vcd / flops
    if share < minimum:
        raise ReportError(f"{name}: only {share:.1f}% of flop outputs have VCD activity, "
                          f"under {minimum}%")
    return share, pins


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("reports", type=Path)
    parser.add_argument("--annotated-min", type=float, required=True,
                        help="least share of flop outputs with VCD activity, in percent")
    args = parser.parse_args()
    directory = args.reports

    try:
        # Size
        size = read(directory, "WC-size.rpt")
        print("Lydd-FA large build, ASAP7, 3.0 ns clock")
        cells = field(size, r"^cells (\d+)", "cell count", "WC-size.rpt")
        flops = field(size, r"^flops (\d+)", "flop count", "WC-size.rpt")
        latches = field(size, r"^latches (\d+)", "latch count", "WC-size.rpt")
        macros = field(size, r"^macros (\d+)", "macro count", "WC-size.rpt")
        area = float(field(size, r"^area (\S+)", "area", "WC-size.rpt"))
        print(f"cells {cells}, flop bits {flops}, latches {latches}, macros {macros}, "
              f"area {area:.1f} um2")

        # Slack per corner
        print()
        print(f"{'corner':8}{'setup WNS ps':>14}{'setup TNS ps':>14}{'failing':>9}"
              f"{'hold WNS ps':>13}{'hold TNS ps':>13}{'failing':>9}")
        for corner in CORNERS:
            source = f"{corner}-slack.rpt"
            slack = read(directory, source)
            setup_wns = float(field(slack, r"^worst slack max (\S+)", "setup slack", source))
            setup_tns = float(field(slack, r"^tns max (\S+)", "setup TNS", source))
            setup_failing = int(field(slack, r"^setup_violators (\d+)", "setup violators", source))
            hold_wns = float(field(slack, r"^worst slack min (\S+)", "hold slack", source))
            hold_tns = float(field(slack, r"^tns min (\S+)", "hold TNS", source))
            hold_failing = int(field(slack, r"^hold_violators (\d+)", "hold violators", source))
            print(f"{corner:8}{setup_wns:>14.1f}{setup_tns:>14.1f}{setup_failing:>9}"
                  f"{hold_wns:>13.1f}{hold_tns:>13.1f}{hold_failing:>9}")

        # Worst paths
        for corner in CORNERS:
            for check in ("setup", "hold"):
                name = f"{corner}-{check}-summary.rpt"
                print()
                print(f"worst {check} paths at {corner} (slack ps)")
                for start, end, slack in worst_paths(read(directory, name), name)[:PATHS_SHOWN]:
                    print(f"  {slack:9.1f}  {start} -> {end}")

        # Power
        print()
        print(f"{'power mW':14}{'internal':>10}{'switching':>11}{'leakage':>10}{'total':>10}"
              f"{'macro':>10}{'std cells':>11}{'sequential':>12}{'VCD pins':>10}"
              f"{'flop outputs':>14}")
        for corner in CORNERS:
            for load in LOADS:
                name = f"{corner}-power-{load}.rpt"
                text = read(directory, name)
                values = power_group(text, "Total", name)
                macro = power_group(text, "Macro", name)[3]
                sequential = power_group(text, "Sequential", name)[3]
                activity_name = f"{corner}-activity-{load}.rpt"
                share, pins = annotated(read(directory, activity_name), activity_name,
                                        args.annotated_min)
                label = f"{corner} {load}"
                print(f"{label:14}{values[0] * 1e3:>10.2f}{values[1] * 1e3:>11.2f}"
                      f"{values[2] * 1e3:>10.2f}{values[3] * 1e3:>10.2f}{macro * 1e3:>10.2f}"
                      f"{(values[3] - macro) * 1e3:>11.2f}{sequential * 1e3:>12.2f}{pins:>10}"
                      f"{share:>13.1f}%")
    except ReportError as error:
        print(f"synth report: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
