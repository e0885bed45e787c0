#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test.

A mutant is killed when its test fails, the testbench's cycle watchdog
included. A mutant whose copy does not build, or whose line no longer
holds the old text, is reported as such and is neither killed nor a
survivor. The test column names a unit folder, optionally followed by a
colon and a test filter (as in dv/units/reseq:test_random_traffic), in
which case only the matching tests of that unit run.
Usage: run.py [--units a,b] [--jobs N]
"""
import argparse
import csv
import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("table.csv")
SURVIVORS = Path(__file__).with_name("survivors.csv")
WORK = ROOT / "build" / "mutants"


def unit_runs(unit):
    settings = {}
    for line in (ROOT / "dv" / "units" / unit / "unit.mk").read_text().splitlines():
        if ":=" in line:
            key, value = line.split(":=", 1)
            settings[key.strip()] = value.split()
    tests = settings.get("UNIT_TESTS", [])
    return tests if settings.get("UNIT_SPLIT") else [",".join(tests)]


def unit_seconds():
    """Wall time of each unit's simulator runs in the last make test, from build/test/times.txt."""
    seconds = {}
    times = ROOT / "build" / "test" / "times.txt"
    if times.exists():
        for line in times.read_text().splitlines():
            words = line.split()
            parts = Path(words[1]).parts if len(words) == 2 else ()
            for index in range(1, len(parts) - 2):
                if parts[index - 1] == "test" and parts[index + 1] == "sim" and words[0].isdigit():
                    seconds[parts[index]] = seconds.get(parts[index], 0) + int(words[0])
                    break
    return seconds


def run_one(row):
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for part in ("rtl", "dv", "tools", "Makefile"):
        source = ROOT / part
        if source.is_dir():
            shutil.copytree(source, copy / part, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy(source, copy / part)
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row, "line gone"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    unit = row["unit"]
    markers = [f"build/test/{unit}/sim/{run}.ok" for run in unit_runs(unit)]
    environment = dict(os.environ)
    environment.pop("COCOTB_TEST_FILTER", None)
    if ":" in row["test"]:
        environment["COCOTB_TEST_FILTER"] = row["test"].split(":", 1)[1]
    result = subprocess.run(["make", "--no-print-directory", "-C", str(copy)] + markers,
                            capture_output=True, text=True, env=environment)
    log = result.stdout + result.stderr
    (copy / "mutant.log").write_text(log)
    if "FAIL" in log:
        sim_logs = list((copy / "build" / "test" / unit).rglob("sim.log"))
        started = any("cocotb" in path.read_text(errors="replace") for path in sim_logs)
        return row, ("killed" if started else "does not build")
    if all((copy / marker).exists() for marker in markers):
        return row, "survived"
    return row, "does not build"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="")
    parser.add_argument("--ids", default="")
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    with TABLE.open() as handle:
        rows = list(csv.DictReader(line for line in handle if not line.startswith("#")))
    if args.units:
        wanted = set(args.units.split(","))
        rows = [row for row in rows if row["unit"] in wanted]
    if args.ids:
        wanted_ids = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted_ids]
    # Start the mutants whose unit tests ran longest in the last make test first, so that a
    # long one does not start last and run alone. Without those times the table order stays.
    seconds = unit_seconds()
    if seconds:
        rows.sort(key=lambda row: -seconds.get(row["unit"], 0))
    print(f"running {len(rows)} mutants")
    outcome = {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict in pool.map(run_one, rows):
            outcome[row["id"]] = verdict
            print(f"  {row['id']} {row['file']}:{row['line']} {row['operator']}: {verdict}", flush=True)
    listed = {}
    with SURVIVORS.open() as handle:
        for row in csv.DictReader(line for line in handle if not line.startswith("#")):
            listed[row["id"]] = row
    killed = sum(1 for v in outcome.values() if v == "killed")
    survived = [k for k, v in outcome.items() if v == "survived"]
    other = [k for k, v in outcome.items() if v not in ("killed", "survived")]
    print(f"killed {killed}, survived {len(survived)}, not run {len(other)}")
    for key in survived:
        entry = listed.get(key)
        state = f"listed as {entry['status']}: {entry['reason']}" if entry else "not listed"
        print(f"survivor: {key}, {state}")
    waived = sum(1 for row in listed.values() if row["status"] == "waived")
    unlisted = [key for key in survived if key not in listed]
    unproved = [key for key in survived if key in listed and listed[key]["status"] not in ("waived", "proved")]
    for key in unlisted:
        print(f"FAIL: {key} survives and is not listed in {SURVIVORS.name}")
    for key in unproved:
        print(f"FAIL: {key} survives and is {listed[key]['status']}, neither proved equivalent nor waived")
    if waived > 2:
        print(f"FAIL: {waived} waivers, at most two are allowed")
    for key in other:
        print(f"FAIL: {key} {outcome[key]}, so its row must leave the table")
    sys.exit(1 if unlisted or unproved or other or waived > 2 else 0)


if __name__ == "__main__":
    main()
