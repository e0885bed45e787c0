#!/usr/bin/env python3
"""Print the closing line of a test run from the marker files it expected."""
import os
import sys

expected = sys.argv[1:]
passed = [m for m in expected if os.path.exists(m)]
failed = [m for m in expected if not os.path.exists(m)]
for marker in failed:
    print(f"failed: {marker[:-3]}")
print(f"{len(passed)} passed, {len(failed)} failed")
sys.exit(1 if failed or not expected else 0)
