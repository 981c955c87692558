#!/usr/bin/env python3
"""Check the layout runs of the OpenROAD flow and print their figures."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
STAGES = ("3_place", "4_cts", "6_final")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file() or path.stat().st_size == 0:
        raise ReportError(f"{path.name} is missing or empty")
    return path.read_text()


def number(text, pattern, name, source):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise ReportError(f"{source} has no {name}")
    return int(match.group(1))


# One lfa_slack report, written by pnr/slack.tcl at a stage
def slack_report(reports, stage):
    name = f"lfa_slack_{stage}.rpt"
    text = read(reports / name)
    figures = {"cells": number(text, r"^cells (\d+) ", "cell count", name)}
    figures["macros"] = number(text, r" macros (\d+) ", "macro count", name)
    if stage == "6_final":
        figures["unrouted"] = number(text, r"^unrouted (\d+)$", "unrouted net count", name)
    for corner in CORNERS:
        for delay in ("max", "min"):
            match = re.search(
                rf"^{corner} {delay} slack (-?[\d.]+) failing (\d+) endpoint (\S+)$",
                text,
                re.MULTILINE,
            )
            if not match:
                raise ReportError(f"{name} has no {delay} slack at {corner}")
            figures[corner, delay] = (float(match.group(1)), int(match.group(2)), match.group(3))
    return figures


def check_run(build, run):
    unit, size = run.split(":")
    nickname = f"{unit}_{size}"
    reports = build / f"{unit}-{size}" / "reports" / "asap7" / nickname / "base"
    logs = build / f"{unit}-{size}" / "logs" / "asap7" / nickname / "base"

    synth = read(reports / "synth_stat.txt")
    figures = {"synth_cells": number(synth, r"^\s+(\d+)\s+[\d.Ee+-]+\s+cells$", "cell count", "synth_stat.txt")}

    route = json.loads(read(logs / "5_2_route.json"))
    if "detailedroute__route__drc_errors" not in route:
        raise ReportError("5_2_route.json has no DRC count")
    figures["drc"] = int(route["detailedroute__route__drc_errors"])

    figures["stages"] = {stage: slack_report(reports, stage) for stage in STAGES}
    return figures


def slack_text(figures, corner, delay):
    slack, failing, endpoint = figures[corner, delay]
    text = f"{slack:+.1f} ps"
    if failing:
        text += f" ({failing} endpoints failing, worst at {endpoint})"
    return text


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", type=Path, help="folder that holds one flow folder per run")
    parser.add_argument("runs", nargs="+", help="unit:size")
    args = parser.parse_args()

    failed = False
    for run in args.runs:
        try:
            figures = check_run(args.build, run)
        except (ReportError, ValueError, json.JSONDecodeError) as error:
            print(f"pnr: {run}: {error}")
            failed = True
            continue

        final = figures["stages"]["6_final"]
        print(f"pnr: {run}: {figures['synth_cells']} cells after synthesis, "
              f"{final['cells']} cells and {final['macros']} macros after routing")
        print(f"pnr: {run}: {final['unrouted']} unrouted nets, {figures['drc']} router DRC violations")
        for stage, report in figures["stages"].items():
            for corner in CORNERS:
                print(f"pnr: {run}: {stage} {corner} setup {slack_text(report, corner, 'max')}, "
                      f"hold {slack_text(report, corner, 'min')}")

        problems = []
        if final["unrouted"]:
            problems.append("unrouted nets")
        if figures["drc"]:
            problems.append("router DRC violations")
        for corner in CORNERS:
            for delay, check in (("max", "setup"), ("min", "hold")):
                if final[corner, delay][0] < 0:
                    problems.append(f"negative {check} slack at {corner}")
        if problems:
            print(f"pnr: {run}: FAILED, {', '.join(problems)}")
            failed = True
        else:
            print(f"pnr: {run}: PASSED")

    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
