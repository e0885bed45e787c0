#!/usr/bin/env bash
# Equivalence of one unit's netlist with its RTL
# Usage: equiv.sh MODULE OUT_DIR [NAME=VALUE ..]
# Environment: SYNTH_THREADS, EQUIV_WALL_S (time budget of the proof, default 3600),
#   EQUIV_GOLDEN_X (free by default, or dont_care), EQUIV_NETLIST (a routed netlist of the
#   unit at the given parameters, proved in place of the one synthesized here)
set -euo pipefail

top=$1; out=$2
shift 2
params=("$@")
routed=${EQUIV_NETLIST:-}
root=$(cd "$(dirname "$0")/.." && pwd)
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
macros=(fakeram7_64x256 fakeram7_256x32 fakeram7_256x34 fakeram7_2048x39 fakeram7_128x64
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46)

# Work in the real folder, with every input one folder below it
cd "$root"
mkdir -p "$out"
out=$(cd "$out" && pwd -P)
rm -rf "$out/in" "$out/report.json"
mkdir -p "$out/in"

# Unpack the slow-corner cells for the checker
libs=()
for lib in asap7sc7p5t_AO_RVT_SS_nldm_211120 asap7sc7p5t_INVBUF_RVT_SS_nldm_220122 \
  asap7sc7p5t_OA_RVT_SS_nldm_211120 asap7sc7p5t_SEQ_RVT_SS_nldm_220123 \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120; do
  if [ -f "$lib_dir/$lib.lib.gz" ]; then
    gzip -dc "$lib_dir/$lib.lib.gz" > "$out/in/$lib.lib"
  else
    cp "$lib_dir/$lib.lib" "$out/in/$lib.lib"
  fi
  libs+=("in/$lib.lib")
done

# Copy the RAM macros' Liberty, which gives the reference and the checker their pins
macro_libs=()
for macro in "${macros[@]}"; do
  cp "$lib_dir/$macro.lib" "$out/in/$macro.lib"
  macro_libs+=("in/$macro.lib")
done

# Synthesize the unit alone with its inner stages, which also guide the proof of a routed
# netlist synthesized from the same sources and parameters
echo "equiv: synthesizing $top with stages at {${params[*]}}, log in $out/in/synth.log"
start=$(date +%s)
SYNTH_TOP=$top SYNTH_STAGES=$out/in/stages gatesyn tools/synth.tcl "$out/in" "${params[@]}" \
  > "$out/in/synth.log" 2>&1 || {
  tail -n 20 "$out/in/synth.log"
  echo "equiv: synthesis of $top failed"
  exit 1
}
grep -q "^synth: done" "$out/in/synth.log" || { echo "equiv: synthesis of $top did not finish"; exit 1; }
grep "^synth: total" "$out/in/synth.log"
echo "equiv: synthesis took $(( $(date +%s) - start )) s"

# Take the routed netlist in place of the synthesized one, without its fill, decap and tap
# cells, which have no logic
ignored=()
if [ -n "$routed" ]; then
  [ -f "$routed" ] || { echo "equiv: no routed netlist at $routed"; exit 1; }
  mv "$out/in/$top.v" "$out/in/$top.synth.v"
  cp "$routed" "$out/in/$top.v"
  mapfile -t ignored < <(grep -oE '^[[:space:]]*(FILLER|FILLERxp5|DECAPx[0-9]+|TAPCELL)_ASAP7_75t_[A-Z]+' \
    "$out/in/$top.v" | tr -d '[:blank:]' | sort -u)
  echo "equiv: proving the routed netlist $routed, ignoring ${ignored[*]:-no cell}"
fi

# Write the reference from the same sources
echo "equiv: writing the reference"
box_args=()
for macro in "${macros[@]}"; do
  box_args+=(--blackbox "$macro" --lib "$out/in/$macro.lib")
done
files=$(sed -e 's/#.*//' -e 's://.*::' -e '/^[[:space:]]*$/d' rtl/ins_switch.f)
# shellcheck disable=SC2086
param_args=()
for param in "${params[@]}"; do
  param_args+=(-G "$param")
done
gatesyn ref --top "$top" -D SYNTHESIS=1 -D INS_RAM_MACROS=1 "${param_args[@]}" "${box_args[@]}" \
  --findings "$out/in/ref.findings" -o "$out/in/ref.v" $files > "$out/in/ref.log" 2>&1 || {
  tail -n 20 "$out/in/ref.log"
  echo "equiv: the reference of $top was not written"
  exit 1
}
[ -f "$out/in/ref.v.boxes" ] || : > "$out/in/ref.v.boxes"

# An x in the reference (reads past an end, x constants, undriven nets, case pragmas) is
# listed. The proof holds the netlist to every value of such an x unless EQUIV_GOLDEN_X
# is dont_care, which lets the netlist take any value there and says less.
golden_x=${EQUIV_GOLDEN_X:-free}
if grep -q -E "^(x|z|undriven|full_case|parallel_case)\b" "$out/in/ref.findings"; then
  echo "equiv: the reference holds x, proved with golden_x: $golden_x:"
  grep -E "^(x|z|undriven|full_case|parallel_case)\b" "$out/in/ref.findings" | head -n 20
fi
if grep -q -E "^(latch|stop)\b" "$out/in/ref.findings"; then
  grep -E "^(latch|stop)\b" "$out/in/ref.findings"
  echo "equiv: the reference of $top has a latch or was not written"
  exit 1
fi

# Write the job
lib_list=$(printf "'%s', " "${libs[@]}" "${macro_libs[@]}")
ignored_line=
if [ ${#ignored[@]} -gt 0 ]; then
  ignored_line="ignored_cells: [$(printf "'%s', " "${ignored[@]}" | sed 's/, $//')]"
fi
cat > "$out/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/$top.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['i_clk']
hints: ['in/stages']
budget_wall_s: ${EQUIV_WALL_S:-3600}
threads: ${SYNTH_THREADS:-2}
report_json: 'report.json'
log_file: 'eqcheck.log'
$ignored_line
EOF

# Prove; only exit 0 is a pass
echo "equiv: proving $top, log in $out/eqcheck.log"
start=$(date +%s)
status=0
(cd "$out" && eqcheck --config job.yaml) > "$out/run.log" 2>&1 || status=$?
tail -n 5 "$out/run.log"
echo "equiv: proof took $(( $(date +%s) - start )) s"
case $status in
  0) echo "equiv: $top PASS, netlist equal to the RTL" ;;
  1) echo "equiv: $top FAIL, netlist differs from the RTL" ;;
  2) echo "equiv: $top FAIL, no answer within the budget" ;;
  *) echo "equiv: $top FAIL, the checker refused the job or could not run (exit $status)" ;;
esac
exit $(( status == 0 ? 0 : 1 ))
