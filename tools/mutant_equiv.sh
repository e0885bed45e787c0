#!/usr/bin/env bash
# Prove a deliberate test bug equivalent to the design: the netlist of the mutated unit
# against the reference of the unmutated RTL
# Usage: mutant_equiv.sh ID [MODULE]   (a row of dv/mutants/table.csv)
# MODULE proves the module that holds the mutated line instead of the whole unit. It must be
# the module defined in the row's file and take no parameters, so that the proof covers every
# instance of it.
set -euo pipefail

id=$1
module=${2:-}
root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/mutant_equiv/$id
cd "$root"

# Read the row
row=$(python3 - "$id" <<'PY'
import csv, sys
rows = csv.DictReader(l for l in open("dv/mutants/table.csv") if not l.startswith("#"))
for r in rows:
    if r["id"] == sys.argv[1]:
        print(r["unit"], r["file"], r["line"])
        break
else:
    sys.exit(f"no row {sys.argv[1]}")
PY
)
read -r unit file line <<< "$row"
top=ins_$unit
if [ -n "$module" ]; then
  grep -q -E "^module $module\b" "$file" || { echo "mutant_equiv: $file does not define $module"; exit 1; }
  python3 - "$file" "$module" <<'PY' || exit 1
import re, sys
text = open(sys.argv[1]).read()
match = re.search(r"^module\s+" + sys.argv[2] + r"\b(.*?)\);", text, re.S | re.M)
header = re.sub(r"//.*", "", match.group(1)) if match else ""
block = re.search(r"#\((.*?)\)\s*\(", header, re.S)
items = [item.strip() for item in block.group(1).split(",")] if block else []
if any(item and not item.startswith("localparam") for item in items):
    sys.exit(f"mutant_equiv: {sys.argv[2]} takes parameters, so a proof of it alone would not cover its instances")
PY
  top=$module
fi
echo "mutant_equiv: $id, $file line $line, unit $top"

# Apply the fault to a copy of the design
rm -rf "$work"
mkdir -p "$work/tree"
cp -r rtl tools syn "$work/tree/"
python3 - "$id" "$work/tree" <<'PY'
import csv, sys
from pathlib import Path
rows = csv.DictReader(l for l in open("dv/mutants/table.csv") if not l.startswith("#"))
r = next(r for r in rows if r["id"] == sys.argv[1])
path = Path(sys.argv[2]) / r["file"]
lines = path.read_text().splitlines(keepends=True)
index = int(r["line"]) - 1
if lines[index].strip() != r["old"]:
    sys.exit("the row's line no longer holds its old text")
indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + r["new"] + "\n"
path.write_text("".join(lines))
PY

# Synthesize the mutated unit and write its proof job
(cd "$work/tree" && bash tools/equiv.sh "$top" "$work/eq") > "$work/mutant.log" 2>&1 || true
[ -f "$work/eq/job.yaml" ] || { tail -n 20 "$work/mutant.log"; echo "mutant_equiv: $id FAIL, no proof job"; exit 1; }

# Swap in the reference of the unmutated RTL and prove again
macros=(fakeram7_64x256 fakeram7_256x32 fakeram7_256x34 fakeram7_2048x39 fakeram7_128x64
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46)
box_args=()
for macro in "${macros[@]}"; do
  box_args+=(--blackbox "$macro" --lib "$work/eq/in/$macro.lib")
done
files=$(sed -e 's/#.*//' -e 's://.*::' -e '/^[[:space:]]*$/d' rtl/ins_switch.f)
# shellcheck disable=SC2086
gatesyn ref --top "$top" -D SYNTHESIS=1 -D INS_RAM_MACROS=1 "${box_args[@]}" \
  --findings "$work/eq/in/ref.findings" -o "$work/eq/in/ref.v" $files > "$work/ref.log" 2>&1
rm -f "$work/eq/report.json"
status=0
(cd "$work/eq" && eqcheck --config job.yaml) > "$work/proof.log" 2>&1 || status=$?
tail -n 2 "$work/proof.log"
if [ "$status" -eq 0 ]; then
  echo "mutant_equiv: $id PASS, the mutated netlist equals the unmutated RTL"
else
  echo "mutant_equiv: $id FAIL (exit $status)"
fi
exit $(( status == 0 ? 0 : 1 ))
