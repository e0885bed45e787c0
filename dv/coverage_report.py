#!/usr/bin/env python3
"""Line and branch coverage of the RTL and the cover points, against their targets."""
import argparse
import os
import re
import sys


def read_list(path, seen=None):
    """Return the source files a .f list names, following nested -f lines."""
    seen = seen if seen is not None else []
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            line = re.sub(r"(#|//).*", "", raw).strip()
            if not line or line.startswith("+"):
                continue
            words = line.split()
            if words[0] == "-f":
                read_list(words[1], seen)
            elif not line.startswith("-") and line not in seen:
                seen.append(line)
    return seen


def read_exclusions(path):
    """Return (file, first, last, reason) for each exclusion; fail on a missing reason."""
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            match = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?\s+(\S.*)", line)
            if not match:
                sys.exit(f"coverage: {path}:{number}: want 'file:line[-line] reason', got '{line}'")
            first = int(match.group(2))
            last = int(match.group(3) or first)
            exclusions.append([match.group(1), first, last, match.group(4), 0])
    return exclusions


def read_info(path):
    """Return {file: (lines {line: hits}, branches [(line, hits)])} from an lcov file."""
    records = {}
    current = None
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            key, _, value = line.partition(":")
            if key == "SF":
                current = records.setdefault(os.path.normpath(value), ({}, []))
            elif key == "DA" and current is not None:
                where, hits = value.split(",")[:2]
                current[0][int(where)] = current[0].get(int(where), 0) + int(hits)
            elif key == "BRDA" and current is not None:
                where, _block, kind, hits = value.split(",")
                # Verilator lists each line's own block too; only the arms are branches
                if kind != "block":
                    current[1].append((int(where), 0 if hits == "-" else int(hits)))
            elif key in ("TN", "BRF", "BRH", "LF", "LH", "FNF", "FNH") or line == "end_of_record":
                continue
            else:
                sys.exit(f"coverage: {path}:{number}: unexpected line '{line}'")
    return records


def read_points(path):
    """Return {label: hits} of the cover points in a Verilator coverage file."""
    points = {}
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if line.startswith("#") or not line:
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                sys.exit(f"coverage: {path}:{number}: unexpected line '{line}'")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            if fields.get("t") == "user":
                label = fields.get("o", "")
                points[label] = points.get(label, 0) + int(match.group(2))
    return points


def read_waivers(path):
    """Return {label: reason} for the cover points that need not be reached."""
    waivers = {}
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            match = re.fullmatch(r"(\w+)\s+(\S.*)", line)
            if not match:
                sys.exit(f"coverage: {path}:{number}: want 'label reason', got '{line}'")
            waivers[match.group(1)] = match.group(2)
    return waivers


def report_points(points, waivers):
    """Print every cover point with its count; return True when one fails."""
    failed = False
    if not points:
        print("coverage: no cover point was counted")
        return True
    width = max(len(label) for label in points)
    print(f"{'cover point':<{width}}  {'count':>9}")
    for label in sorted(points):
        count = points[label]
        if count > 0:
            verdict = "reached"
        elif label in waivers:
            verdict = f"not reached, waived ({waivers[label]})"
        else:
            verdict = "NOT REACHED"
            failed = True
        print(f"{label:<{width}}  {count:>9}  {verdict}")
    for label in waivers:
        if label not in points:
            print(f"coverage: waiver for {label} names no cover point")
            failed = True
    reached = sum(1 for count in points.values() if count > 0)
    print(f"coverage: {reached} of {len(points)} cover points reached, {len(waivers)} waived")
    return failed


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--info", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--compiled", nargs="*", default=[],
                        help="file lists of the builds that ran")
    parser.add_argument("--scope", nargs="*", default=[],
                        help="file lists whose RTL must be measured")
    parser.add_argument("--points", help="merged coverage file holding the cover points")
    parser.add_argument("--waivers", help="cover points that need not be reached, with reasons")
    args = parser.parse_args()

    # Gather the RTL in scope and what the runs compiled
    compiled = []
    for path in args.compiled:
        read_list(path, compiled)
    scope = list(compiled)
    for path in args.scope:
        read_list(path, scope)
    scope = [os.path.normpath(f) for f in scope if f.startswith("rtl/")]
    compiled = {os.path.normpath(f) for f in compiled}

    records = read_info(args.info)
    exclusions = read_exclusions(args.exclusions)

    # Drop excluded points
    for name, (lines, branches) in records.items():
        for exclusion in exclusions:
            if exclusion[0] != name:
                continue
            inside = [n for n in lines if exclusion[1] <= n <= exclusion[2]]
            for n in inside:
                del lines[n]
            kept = [b for b in branches if not exclusion[1] <= b[0] <= exclusion[2]]
            exclusion[4] += len(inside) + len(branches) - len(kept)
            branches[:] = kept

    # Tabulate per file
    failed = False
    width = max([len(f) for f in scope] + [4])
    print(f"{'file':<{width}}  {'lines':>15}  {'branches':>15}")
    line_hit = line_total = branch_hit = branch_total = 0
    for name in scope:
        if name not in records:
            if name in compiled:
                print(f"{name:<{width}}  {'no points':>15}  {'no points':>15}")
            else:
                print(f"{name:<{width}}  {'not measured':>15}  {'not measured':>15}")
                failed = True
            continue
        lines, branches = records[name]
        hit = sum(1 for n in lines.values() if n > 0)
        taken = sum(1 for _, n in branches if n > 0)
        line_hit += hit
        line_total += len(lines)
        branch_hit += taken
        branch_total += len(branches)
        print(f"{name:<{width}}  {hit:>5}/{len(lines):<5} {percent(hit, len(lines)):5.1f}%"
              f"  {taken:>5}/{len(branches):<5} {percent(taken, len(branches)):5.1f}%")

    # List exclusions and fail on one that matches nothing measured
    for name, first, last, reason, dropped in exclusions:
        if name in records and dropped == 0:
            print(f"coverage: exclusion {name}:{first}-{last} matches no point")
            failed = True
        elif name in records:
            print(f"excluded: {name}:{first}-{last}, {dropped} points ({reason})")

    lines_percent = percent(line_hit, line_total)
    branches_percent = percent(branch_hit, branch_total)
    print(f"{'total':<{width}}  {line_hit:>5}/{line_total:<5} {lines_percent:5.1f}%"
          f"  {branch_hit:>5}/{branch_total:<5} {branches_percent:5.1f}%")
    if line_total == 0:
        print("coverage: no RTL line was measured")
        failed = True
    for label, value in (("lines", lines_percent), ("branches", branches_percent)):
        verdict = "met" if value >= args.target else "missed"
        print(f"coverage: {label} {value:.1f}%, target {args.target:.0f}%, {verdict}")
        failed |= value < args.target

    # List the cover points
    if args.points:
        failed |= report_points(read_points(args.points),
                                read_waivers(args.waivers) if args.waivers else {})
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
