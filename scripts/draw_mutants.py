#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table; rows are only ever appended."""
import re
import subprocess
import sys
from pathlib import Path

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + 1", " - 1"),
    (" - 1", " + 1"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("(!", "(!!"),
    ("~", ""),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|_q\b|_d\b|take|grant|free|owner)")
UNITS = ["seg", "ibuf", "icred", "ltx", "lrx", "rob", "egrant", "pwr_csr"]


def candidates():
    rows = []
    for unit in UNITS:
        for path in sorted(Path("rtl", unit).glob("*.sv")):
            in_comment = False
            for number, text in enumerate(path.read_text().splitlines(), 1):
                code = text.split("//")[0]
                if in_comment or code.strip().startswith(("`", "import", "localparam")):
                    in_comment = in_comment and "*/" not in text
                    continue
                if "/*" in code:
                    in_comment = "*/" not in code
                    continue
                if "assert" in code or "$" in code:
                    continue
                op = next((o for o in OPERATORS if o[0] in code), None)
                if op is None:
                    continue
                kind = "control" if CONTROL.search(code) else "data"
                rows.append((unit, str(path), number, kind, code.rstrip(), op))
    return rows


def shuffled(lines, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"],
                            capture_output=True, check=True).stdout
    Path("/tmp/lfa_mutant_seed").write_bytes(source)
    out = subprocess.run(["shuf", "--random-source=/tmp/lfa_mutant_seed"],
                         input="\n".join(lines) + "\n", capture_output=True,
                         text=True, check=True).stdout
    return [line for line in out.splitlines() if line]


def main():
    table = Path(sys.argv[1])
    count = int(sys.argv[2])
    seed = sys.argv[3]
    tests = dict(line.split() for line in Path(sys.argv[4]).read_text().splitlines()
                 if line.strip() and not line.startswith("#"))
    existing = table.read_text().splitlines() if table.exists() else []
    rows_so_far = [r for r in existing if r.startswith("M")]
    taken = {tuple(r.split("\t")[2:4]) for r in rows_so_far}
    rows = candidates()
    keyed = {f"{r[1]}:{r[2]}": r for r in rows}
    control = shuffled([k for k, r in keyed.items() if r[3] == "control"], seed)
    data = shuffled([k for k, r in keyed.items() if r[3] == "data"], seed)
    # Each kind is topped up to half of count, so rows that left are replaced in their own kind
    have = {kind: sum(r.split("\t")[4] == kind for r in rows_so_far) for kind in ("control", "data")}
    picks = []
    for pool in (control, data):
        for key in pool:
            kind = keyed[key][3]
            if have[kind] + len([p for p in picks if p[3] == kind]) >= count // 2:
                break
            unit, path, number, kind, code, op = keyed[key]
            if (path, str(number)) not in taken:
                picks.append(keyed[key])
    lines = existing or [
        "# Deliberate test bugs: each row is one planted RTL fault, applied only to a copy "
        "of the tree by make mutants",
        "id\tunit\tfile\tline\tkind\told\tnew\ttest"]
    # Numbers of rows that left are not given again
    next_id = max([int(r.split("\t")[0][1:]) for r in rows_so_far], default=0) + 1
    for unit, path, number, kind, code, (old, new) in picks:
        mutated = code.replace(old, new, 1)
        lines.append("\t".join([f"M{next_id:02d}", unit, path, str(number), kind,
                                code.strip(), mutated.strip(), tests[unit]]))
        next_id += 1
    table.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
