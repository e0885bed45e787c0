#!/usr/bin/env bash
# Run a unit test on a synthesized netlist, from X
# Usage: netlist_sim.sh UNIT MODULE NETLIST OUT_DIR [testbench arguments...]
#   UNIT     folder under dv/units whose unit.mk names the testbench top and tests
#   MODULE   the synthesized module; dv/netlist/MODULE_netlist_ports.sv puts its
#            netlist, renamed MODULE_netlist, behind the RTL ports
#   NETLIST  the netlist of MODULE
# Environment: SEED, NETLIST_CONTROL (patterns of the outputs that must be known after
#   reset, default every output), NETLIST_TESTS (test modules, default the unit's),
#   NETLIST_DUT (path of the netlist under the testbench top, default u_dut.u_netlist)
set -euo pipefail

unit=$1; module=$2; netlist=$3; out=$4; shift 4
root=$(cd "$(dirname "$0")/.." && pwd)
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
cd "$root"

# Check the inputs
[ -f "$netlist" ] || { echo "netlist-sim: no netlist $netlist"; exit 1; }
ports=dv/netlist/${module}_netlist_ports.sv
[ -f "$ports" ] || { echo "netlist-sim: no $ports for $module"; exit 1; }
tb_top=$(sed -n 's/^UNIT_TOP *:= *//p' "dv/units/$unit/unit.mk")
tests=${NETLIST_TESTS:-$(sed -n 's/^UNIT_TESTS *:= *//p' "dv/units/$unit/unit.mk")}
tests=$(echo $tests | tr ' ' ',')
[ -n "$tb_top" ] && [ -n "$tests" ] || { echo "netlist-sim: no UNIT_TOP or UNIT_TESTS in dv/units/$unit/unit.mk"; exit 1; }
rm -rf "$out"
mkdir -p "$out"

# Rename the netlist's module so that the port wrapper can take the RTL name
sed -e "s/^module $module(/module ${module}_netlist(/" "$netlist" > "$out/netlist.v"
grep -q "^module ${module}_netlist(" "$out/netlist.v" || { echo "netlist-sim: no module $module in $netlist"; exit 1; }

# List packages and testbench files of the unit, the netlist and the cell and macro models
{
  grep -h -E "_pkg\.sv$" "dv/units/$unit/files.f" rtl/ins_switch.f | sort -u
  for model in "$cells"/*RVT*.v "$cells"/empty.v; do
    echo "-v $model"
  done
  ls dv/macros/*.sv
  echo "$out/netlist.v"
  echo "$ports"
  grep -h -v -E "^(rtl/|-f )" "dv/units/$unit/files.f"
} > "$out/files.f"
echo "netlist-sim: $module netlist in $tb_top, tests $tests, file list $out/files.f"

# Run the reset check, then the unit's tests, from X and without timing checks
status=0
NETLIST_DUT=${NETLIST_DUT:-u_dut.u_netlist} TEST_DIR=dv/units/$unit \
  "$root/tools/cocotb_sim.sh" sim "$tb_top" "$out/files.f" "netlist.reset_known,$tests" "$out/run" \
  -nospecify "$@" || status=$?
grep -h "netlist:" "$out/run/sim.log" | sed -e 's/^ *[0-9.]*ns //' | head -n 20 || true
if [ $status -eq 0 ]; then
  echo "netlist-sim: $module PASS"
else
  echo "netlist-sim: $module FAIL, see $out/run/sim.log"
fi
exit $status
