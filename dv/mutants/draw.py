#!/usr/bin/env python3
"""Draw mutant lines from the RTL and append them to the mutant table.

Lines are drawn with shuf from a fixed random source, half from control
logic and half from the datapath, and each gets the first fault of a fixed
operator list that applies to it. Existing rows are never redrawn.
Usage: draw.py COUNT [--control-only] [UNIT ...]
"""
import csv
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("table.csv")
NOTE = ("# Deliberate test bugs: each row is a one-line fault applied to a copy of the RTL,\n"
        "# never to the product, and run against the unit tests named in its test column.\n")
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]

# Fixed operator list, tried in this order
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("plus-to-minus", r" \+ ", " - "),
    ("minus-to-plus", r" - ", " + "),
    ("lt-to-le", r" < ", " <= "),
    ("gt-to-ge", r" > ", " >= "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("not-dropped", r"!(?=[a-z(])", ""),
    ("invert-dropped", r"~(?=[a-z(])", ""),
    ("fill-zero-to-one", r"'0", "'1"),
]
CONTROL = re.compile(r"\bif\b|\bcase\b|\?|valid|ready|grant|state|_en\b|pop|push|hold|deny|empty|full")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|input|output|logic|typedef|assert|a_\w+\s*:)")


def candidates(units):
    control, data = [], []
    for unit in units:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            in_assert = False
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if "`ifndef SYNTHESIS" in text:
                    in_assert = True
                if in_assert or SKIP.match(text) or not text.strip():
                    continue
                code = text.split("//")[0]
                if not any(re.search(op[1], code) for op in OPERATORS):
                    continue
                entry = f"{unit}\t{path.relative_to(ROOT)}\t{number}"
                (control if CONTROL.search(code) else data).append(entry)
    return control, data


def shuffled(entries, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"],
                            capture_output=True, check=True).stdout
    tmp = Path("/tmp/ins_mutant_random")
    tmp.write_bytes(source)
    result = subprocess.run(["shuf", f"--random-source={tmp}"], input="\n".join(entries),
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    count = int(sys.argv[1])
    control_only = "--control-only" in sys.argv[2:]
    units = [arg for arg in sys.argv[2:] if not arg.startswith("--")]
    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = list(csv.DictReader(line for line in handle if not line.startswith("#")))
    taken = {(row["file"], row["line"]) for row in rows}
    control, data = candidates(units)
    picks = []
    for kind, pool in (("control", control), ("data", data)):
        want = count // 2 if kind == "control" else count - count // 2
        if control_only:
            want = count if kind == "control" else 0
        for entry in shuffled(pool, 2026 + len(rows)):
            unit, file, line = entry.split("\t")
            if (file, line) in taken or want == 0:
                continue
            text = (ROOT / file).read_text().splitlines()[int(line) - 1]
            code = text.split("//")[0]
            for name, pattern, repl in OPERATORS:
                if re.search(pattern, code):
                    new_code = re.sub(pattern, repl, code, count=1)
                    new = new_code + text[len(code):]
                    picks.append({"unit": unit, "file": file, "line": line, "kind": kind,
                                  "operator": name, "old": text.strip(), "new": new.strip(),
                                  "test": f"dv/units/{unit}"})
                    taken.add((file, line))
                    want -= 1
                    break
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for pick in picks:
        pick["id"] = f"M{next_id:02d}"
        next_id += 1
        rows.append(pick)
    with TABLE.open("w", newline="") as handle:
        handle.write(NOTE)
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)
    print(f"drew {len(picks)} mutants, table holds {len(rows)}")


if __name__ == "__main__":
    main()
