#!/usr/bin/env python3
"""Match every clock gate of rob and egrant to a hold check that its gates task proved."""

import collections
import glob
import re
import sqlite3
import sys


def gates_in_sources(unit):
    names = collections.Counter()
    for path in sorted(glob.glob(f"rtl/{unit}/*.sv")):
        with open(path) as source:
            for line in source:
                match = re.match(r"\s*lfa_clk_gate\s+(\w+)", line)
                if match:
                    names[match.group(1)] += 1
    return names


def gates_in_model(task_dir):
    """Gate instances of the elaborated proof model, by hierarchical path."""
    paths = set()
    try:
        with open(f"{task_dir}/model/design.il") as model:
            for line in model:
                match = re.match(r"\s*wire\b.*\s\\(\S+)\.gclk_o\s*$", line)
                if match:
                    paths.add(match.group(1))
    except OSError as error:
        return None, str(error)
    return paths, None


def proved_checks(task_dir):
    """Hold checks with a final PASS in a prove-mode task that passed as a whole."""
    try:
        with open(f"{task_dir}/status") as status:
            if not status.readline().startswith("PASS"):
                return None, "the task did not pass"
        db = sqlite3.connect(f"file:{task_dir}/status.sqlite?mode=ro", uri=True)
        modes = [row[0] for row in db.execute("select mode from task")]
        rows = db.execute(
            "select p.hdlname, s.status from task_property p "
            "join task_property_status s on s.task_property = p.id "
            "where p.kind = 'ASSERT' order by s.id")
        last = {}
        for name, status in rows:
            last[name] = status
    except (OSError, sqlite3.Error) as error:
        return None, str(error)
    if modes != ["prove"]:
        return None, f"the task ran in mode {modes}, not prove"
    names = collections.Counter()
    paths = set()
    for name, status in last.items():
        match = re.search(r"(u_\w+?)_props\.p_gate_hold$", name)
        if match and status == "PASS":
            names[match.group(1)] += 1
            path = re.sub(r"_props\.p_gate_hold$", "", name.split(".", 1)[1]).replace("\\", "")
            paths.add(path)
    return (names, paths), None


def main():
    formal_dir = sys.argv[1]
    failed = False
    for unit in ("rob", "egrant"):
        gates = gates_in_sources(unit)
        task_dir = f"{formal_dir}/lfa_{unit}_gates"
        result, error = proved_checks(task_dir)
        if result is None:
            print(f"formal: gate checks of {unit} not proved ({error})")
            failed = True
            continue
        proved, proved_paths = result
        # Every gate that the proof model elaborates, the RAM wrappers' included, needs its own
        # check, because the proof replaces each gate by a wire
        model_paths, error = gates_in_model(task_dir)
        if model_paths is None:
            print(f"formal: proof model of {unit} not readable ({error})")
            failed = True
            continue
        unchecked = sorted(model_paths - proved_paths)
        print(f"formal: {len(model_paths)} clock gates in the {unit} proof model")
        if unchecked:
            print(f"formal: no proved hold check for {unit} gates {' '.join(unchecked)}")
            failed = True
        if not gates:
            print(f"formal: no clock gate found in rtl/{unit}, so the gate count cannot be checked")
            failed = True
            continue
        missing = sorted(name for name in gates if proved[name] < gates[name])
        print(f"formal: {sum(gates.values())} clock gates in {unit}, "
              f"{sum(proved.values())} hold checks proved")
        if missing:
            print(f"formal: no proved hold check for {unit} gates {' '.join(missing)}")
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
