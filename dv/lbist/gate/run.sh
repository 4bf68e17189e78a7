#!/usr/bin/env bash
# Usage: run.sh BUILD_DIR NETLIST
set -u

here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${1:?usage: run.sh BUILD_DIR NETLIST}
netlist=${2:?usage: run.sh BUILD_DIR NETLIST}
sim_run=$root/tools/sim.sh

cd "$root" || exit 1
if [ ! -s "$netlist" ]; then
  echo "FAIL  no netlist at $netlist"
  exit 1
fi
mkdir -p "$build"

# NETLIST UNDER ITS OWN NAME
# The wrapper takes the RTL's module name and parameters, so the netlist's top is renamed.
renamed=$(cd "$build" && pwd)/hlsc_lbist_netlist.v
sed 's/^module hlsc_lbist_top(/module hlsc_lbist_netlist(/' "$netlist" >"$renamed"
if ! grep -q '^module hlsc_lbist_netlist(' "$renamed"; then
  echo "FAIL  no module hlsc_lbist_top in $netlist"
  exit 1
fi
passed=0
failed=0

# Words: name, netlist, random (the netlist from a drawn start) or rtl, file list, top, seed,
# plusargs
run() {
  local name=$1 kind=$2 files=$3 top=$4 seed=$5
  shift 5
  local work=$build/$name
  local log=$build/$name.log
  local start=$SECONDS
  local netlist_args=()
  if [ "$kind" = netlist ]; then
    netlist_args=(--netlist "$renamed")
  elif [ "$kind" = random ]; then
    netlist_args=(--netlist "$renamed" --random-cells "$seed")
  fi
  bash "$sim_run" "${netlist_args[@]}" "$work" "$files" "$top" "$seed" "$@" >"$log" 2>&1
  local status=$?
  if [ "$status" -eq 0 ] && grep -q '^TEST PASSED' "$log"; then
    passed=$((passed + 1))
    echo "PASS  $name $((SECONDS - start)) s"
  else
    failed=$((failed + 1))
    echo "FAIL  $name: exit $status, see $log"
  fi
}

# TOP-LEVEL TESTS ON THE NETLIST
# Two short software runs with different profiles, a run of 37 patterns, and the whole key-on
# run. The key-on test asks for known outputs before the first edge, as the regression draws
# the start of the RTL's registers, so the cells' registers are drawn here.
run patterns_2 netlist dv/lbist/gate.f hlsc_lbist_tb_top 111 +TEST=test_patterns_2 +SEED=111
run short_run netlist dv/lbist/gate.f hlsc_lbist_tb_top 112 +TEST=test_short_run +SEED=112
run keyon_default random dv/lbist/gate.f hlsc_lbist_tb_top 101 +TEST=test_keyon_default \
  +SEED=101 +cut_init=random

# RESET FROM UNKNOWN STATE
# Each state that reset can choose, the shortest reset and a longer one, and data inputs
# left unknown. The RTL runs check the bench itself.
run xreset_mission netlist dv/lbist/gate/xreset.f hlsc_lbist_tb_xreset 1 +mode=mission
run xreset_mission_long_x netlist dv/lbist/gate/xreset.f hlsc_lbist_tb_xreset 1 +mode=mission \
  +reset_cycles=8 +x_payload
run xreset_keyon_x netlist dv/lbist/gate/xreset.f hlsc_lbist_tb_xreset 1 +mode=keyon +x_payload
run xreset_ate_x netlist dv/lbist/gate/xreset.f hlsc_lbist_tb_xreset 1 +mode=ate +x_payload
run xreset_ate_bypass_x netlist dv/lbist/gate/xreset.f hlsc_lbist_tb_xreset 1 +mode=ate \
  +ate_bypass +x_payload
run xreset_mission_rtl rtl dv/lbist/gate/xreset_rtl.f hlsc_lbist_tb_xreset 1 +mode=mission
run xreset_keyon_x_rtl rtl dv/lbist/gate/xreset_rtl.f hlsc_lbist_tb_xreset 1 +mode=keyon +x_payload
run xreset_ate_bypass_x_rtl rtl dv/lbist/gate/xreset_rtl.f hlsc_lbist_tb_xreset 1 +mode=ate \
  +ate_bypass +x_payload

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
