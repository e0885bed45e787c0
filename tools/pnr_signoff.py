#!/usr/bin/env python3
"""Sign-off figures of laid-out units: check, equivalence, result and summary."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
FINAL_FILES = ("6_final.odb", "6_final.sdc", "6_final.spef", "6_final.v")
KEY_WIDTH = 14
REPORT = "signoff.rpt"


def line(key, verdict, value):
    return f"{key:<{KEY_WIDTH}}{verdict:<6}{value}"


def read_report(path):
    figures = {}
    if not path.is_file():
        return figures
    for text in path.read_text().splitlines():
        key = text[:KEY_WIDTH].strip()
        rest = text[KEY_WIDTH:].split(None, 1)
        if key and rest:
            figures[key] = (rest[0], rest[1] if len(rest) > 1 else "")
    return figures


def read_figures(path):
    """Lines that the timing script wrote for one corner, by their first words."""
    figures = {}
    if not path.is_file():
        return figures
    for text in path.read_text().splitlines():
        words = text.split()
        if not words:
            continue
        if words[0] in CHECKS and len(words) >= 5:
            figures[(words[0], words[1])] = words[2:]
        else:
            figures[words[0]] = words[1:]
    return figures


def slack_text(value):
    text = f"{float(value):+.1f}"
    if text in ("-0.0", "+0.0") and is_negative(value):
        text = f"{float(value):+.4g}"
    return text + " ps"


def is_negative(value):
    return value.startswith("-") or float(value) < 0


def route_drc(unit_dir, unit):
    """Violations after detailed routing, from the route metrics and the route DRC report."""
    metrics = unit_dir / "logs/asap7" / unit / "base/5_2_route.json"
    report = unit_dir / "reports/asap7" / unit / "base/5_route_drc.rpt"
    if not metrics.is_file():
        return None, "missing, no detailed route metrics"
    try:
        count = json.loads(metrics.read_text())["detailedroute__route__drc_errors"]
    except (ValueError, KeyError):
        return None, f"unparsed, no DRC count in {metrics}"
    if not isinstance(count, int):
        return None, f"unparsed, DRC count {count!r} in {metrics}"
    if not report.is_file():
        return None, f"{count} in the metrics, but no route DRC report"
    listed = sum(1 for text in report.read_text().splitlines() if text.startswith("violation type:"))
    if listed != count:
        return None, f"{count} in the metrics and {listed} in {report.name}"
    return count, str(count)


def check(args):
    unit_dir = Path(args.dir)
    unit = args.unit
    results = unit_dir / "results/asap7" / unit / "base"
    lines = [f"signoff {unit}"]
    passed = True

    def add(key, ok, value):
        nonlocal passed
        passed = passed and ok is not False
        verdict = "-" if ok is None else ("pass" if ok else "fail")
        lines.append(line(key, verdict, value))

    # Final layout and flow status
    missing = [name for name in FINAL_FILES if not (results / name).is_file()]
    add("layout", not missing, "complete" if not missing else "missing " + ", ".join(missing))
    if args.flow_status is not None:
        add("flow", args.flow_status == "0", f"exit {args.flow_status}")

    # Cells and routing, read at the first corner
    first = read_figures(unit_dir / "signoff" / f"{CORNERS[0]}.txt")
    cells = first.get("cells", [])
    add("cells", None if cells else False, cells[0] if cells else "missing")

    unrouted, routed = first.get("unrouted", []), first.get("routed", [])
    if unrouted and routed and unrouted[0].isdigit() and routed[0] in ("0", "1"):
        ok = unrouted[0] == "0" and routed[0] == "1"
        value = unrouted[0] if routed[0] == "1" else f"{unrouted[0]}, and the router finds the design not routed"
        add("unrouted", ok, value)
    else:
        route_log = unit_dir / "logs/asap7" / unit / "base/5_2_route.log"
        note = ""
        if route_log.is_file() and "Design has unrouted nets" in route_log.read_text(errors="replace"):
            note = ", the router left unrouted nets"
        add("unrouted", False, "missing" + note)

    count, value = route_drc(unit_dir, unit)
    add("drc", count == 0, value)

    # Worst slack of each check at each corner, each timed alone
    endpoints = {}
    for corner in CORNERS:
        figures = read_figures(unit_dir / "signoff" / f"{corner}.txt")
        done = figures.get("done") == [corner]
        for kind in CHECKS:
            key = f"{kind} {corner}"
            words = figures.get((kind, corner))
            if not done or not words:
                add(key, False, "missing")
                continue
            try:
                slack, ends, pin = words[0], int(words[1]), words[2]
                negative = is_negative(slack)
            except ValueError:
                add(key, False, "unparsed " + " ".join(words))
                continue
            endpoints[key] = ends
            add(key, not negative and ends > 0, f"{slack_text(slack)} at {pin}, {ends} endpoints")

    # Both corners must time the same endpoints
    for kind in CHECKS:
        counts = {corner: endpoints.get(f"{kind} {corner}") for corner in CORNERS}
        if None not in counts.values() and len(set(counts.values())) > 1:
            add(f"{kind} ends", False, "the corners time different endpoint counts: " +
                ", ".join(f"{corner} {count}" for corner, count in counts.items()))

    lines.append(line("check", "PASS" if passed else "FAIL", ""))
    (unit_dir / REPORT).write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 0 if passed else 1


def equiv(args):
    unit_dir = Path(args.dir)
    log = Path(args.log)
    if args.status == "none":
        verdict, value = "fail", "not run, no routed netlist"
    else:
        outcome = ""
        if log.is_file():
            found = [text for text in log.read_text(errors="replace").splitlines() if text.startswith("equiv: ")]
            outcome = found[-1][len("equiv: "):] if found else ""
        if args.status == "0" and re.search(r"\bPASS\b", outcome):
            verdict, value = "pass", "equal"
        else:
            verdict, value = "fail", f"exit {args.status}, {outcome or 'no outcome in ' + str(log)}"
    with open(unit_dir / REPORT, "a") as report:
        report.write(line("equivalence", verdict, value) + "\n")
    return 0


def result(args):
    unit_dir = Path(args.dir)
    path = unit_dir / REPORT
    figures = read_report(path)
    needed = ["layout", "flow", "cells", "unrouted", "drc", "check", "equivalence"]
    needed += [f"{kind} {corner}" for corner in CORNERS for kind in CHECKS]
    lacking = [key for key in needed if key not in figures]
    failing = [key for key, (verdict, _) in figures.items() if verdict in ("fail", "FAIL")]
    passed = not lacking and not failing
    text = line("result", "PASS" if passed else "FAIL",
                ("lacks " + ", ".join(lacking) if lacking else "") +
                ("; " if lacking and failing else "") +
                ("fails " + ", ".join(failing) if failing else ""))
    if path.is_file():
        with open(path, "a") as report:
            report.write(text + "\n")
        print(path.read_text(), end="")
    else:
        print(f"signoff: no report at {path}")
    return 0 if passed else 1


def summary(args):
    pnr_dir = Path(args.dir)
    columns = ["unit", "cells", "setup WC", "hold WC", "setup BC", "hold BC", "DRC", "unrouted",
               "equivalence", "result"]
    rows = []
    failed = False
    for unit in args.units:
        figures = read_report(pnr_dir / unit / REPORT)

        def value(key, short=lambda text: text):
            verdict, text = figures.get(key, ("fail", ""))
            if not text or text.startswith("missing") or text.startswith("unparsed"):
                return "-"
            return short(text)

        slack = lambda text: text.split(" ps")[0]
        count = lambda text: text.split(",")[0].split()[0]
        outcome = figures.get("result", ("FAIL", ""))[0]
        failed = failed or outcome != "PASS"
        rows.append([unit, value("cells"), value("setup WC", slack), value("hold WC", slack),
                     value("setup BC", slack), value("hold BC", slack), value("drc", count),
                     value("unrouted", count), value("equivalence", lambda text: text.split(",")[0]),
                     outcome if unit_ran(pnr_dir, unit) else "FAIL (no report)"])

    widths = [max(len(str(row[index])) for row in rows + [columns]) for index in range(len(columns))]
    print("pnr: summary, slacks in ps")
    for row in [columns] + rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())

    # Top-level netlist test
    if not args.netlist_check:
        print("pnr: netlist check FAIL, PNR_NETLIST_CHECK names no target")
        failed = True
    elif args.netlist_status == "0":
        print(f"pnr: netlist check {args.netlist_check} PASS")
    else:
        print(f"pnr: netlist check {args.netlist_check} FAIL (exit {args.netlist_status})")
        failed = True

    print("pnr: FAIL" if failed else "pnr: PASS")
    return 1 if failed else 0


def unit_ran(pnr_dir, unit):
    return (pnr_dir / unit / REPORT).is_file()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)

    one = commands.add_parser("check", help="judge the figures of one finished layout")
    one.add_argument("--unit", required=True)
    one.add_argument("--dir", required=True)
    one.add_argument("--flow-status")
    one.set_defaults(run=check)

    proof = commands.add_parser("equiv", help="add the routed netlist's proof to the report")
    proof.add_argument("--dir", required=True)
    proof.add_argument("--status", required=True)
    proof.add_argument("--log", required=True)
    proof.set_defaults(run=equiv)

    end = commands.add_parser("result", help="add the unit's result and print its report")
    end.add_argument("--dir", required=True)
    end.set_defaults(run=result)

    table = commands.add_parser("summary", help="print the table of every unit")
    table.add_argument("--dir", required=True)
    table.add_argument("--netlist-check", default="")
    table.add_argument("--netlist-status", default="none")
    table.add_argument("units", nargs="+")
    table.set_defaults(run=summary)

    args = parser.parse_args()
    sys.exit(args.run(args))


if __name__ == "__main__":
    main()
