#!/usr/bin/env python3
"""Coverage runs to repeat."""
import os
import re
import sys


def list_files(path, seen):
    """Add a .f list and the files it names to seen, following nested -f lines."""
    seen.append(path)
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            line = re.sub(r"(#|//).*", "", raw).strip()
            if not line or line.startswith("+"):
                continue
            words = line.split()
            if words[0] == "-f":
                list_files(words[1], seen)
            elif not line.startswith("-"):
                seen.append(line)
    return seen


def unit_of(marker):
    parts = marker.split(os.sep)
    for index in range(len(parts) - 2, 0, -1):
        if parts[index - 1] == "test" and parts[index + 1] in ("sim", "verilator"):
            return parts[index]
    sys.exit(f"coverage: cannot tell the unit of {marker}")


def main():
    newest = {}
    kept = 0
    for marker in sys.argv[1:]:
        if not os.path.exists(marker):
            continue

        # Find the newest source of the marker's unit, named after test in
        # build/test/UNIT/verilator/RUN.ok or, for a module run one test at a time,
        # build/test/UNIT/verilator/MODULE/TEST.ok
        unit = unit_of(marker)
        if unit not in newest:
            sources = list_files(f"dv/units/{unit}/files.f", [])
            newest[unit] = max(os.path.getmtime(f) for f in sources)

        # Drop a marker whose run left no counts or counts older than its sources, so
        # that make runs it again; mixing line numbers of two versions would be wrong
        counts = marker[:-3] + "/coverage.dat"
        if not os.path.exists(counts):
            print(f"coverage: {marker[:-3]} left no coverage file, running it again")
            os.remove(marker)
        elif os.path.getmtime(counts) < newest[unit]:
            print(f"coverage: {marker[:-3]} is older than its sources, running it again")
            os.remove(marker)
        else:
            kept += 1
    print(f"coverage: {kept} of {len(sys.argv) - 1} Verilator runs reused from the tests")


if __name__ == "__main__":
    main()
