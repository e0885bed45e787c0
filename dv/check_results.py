#!/usr/bin/env python3
"""Fail unless a cocotb results file exists, lists tests and shows no failure."""
import sys
import xml.etree.ElementTree as ET

results, log = sys.argv[1], sys.argv[2]
try:
    root = ET.parse(results).getroot()
except (OSError, ET.ParseError) as exc:
    print(f"FAIL: no readable results ({exc}); see {log}")
    sys.exit(1)
cases = root.findall(".//testcase")
failed = [c for c in cases if c.find("failure") is not None or c.find("error") is not None]
skipped = [c for c in cases if c.find("skipped") is not None]
for case in cases:
    state = "FAIL" if case in failed else ("SKIP" if case in skipped else "PASS")
    print(f"  {state} {case.get('classname')}.{case.get('name')}")
if not cases:
    print(f"FAIL: results list no test; see {log}")
    sys.exit(1)
if failed or skipped:
    print(f"FAIL: {len(failed)} failed, {len(skipped)} skipped; see {log}")
    sys.exit(1)
print(f"{len(cases)} passed, 0 failed")
