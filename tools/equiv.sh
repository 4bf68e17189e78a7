#!/usr/bin/env bash
# Prove one unit's netlist equal to its RTL with eqcheck.
# Words: MODULE NETLIST STAGES_DIR WORK_DIR [NAME=VALUE..]
# STAGES_DIR is the --stages folder of the run that synthesized the netlist; NAME=VALUE are
# the unit's parameters as synthesis was given them. Prints one line that starts with PASS or
# FAIL and exits 0 only on eqcheck's exit 0.
# EQUIV_FILELIST names the ASAP7 file list (the subsystem's unless set), and EQUIV_MACROS the
# black boxes as MODULE=SOURCE words (the register file unless set, none when empty).
set -u
module=$1
netlist=$2
stages=$3
work=$4
shift 4

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
budget_s=${EQUIV_BUDGET_S:-3600}
threads=${EQUIV_THREADS:-2}
filelist=${EQUIV_FILELIST:-syn/hlsc_asap7.f}
macros=${EQUIV_MACROS-fakeregfile_128x64=syn/asap7/fakeregfile_128x64.sv}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)

fail() {
  echo "FAIL  $module: $*"
  exit 1
}

[ -s "$netlist" ] || fail "no netlist at $netlist"
[ -f "$stages/hints.lec" ] || fail "no synthesis stages at $stages"

# INPUTS
# eqcheck refuses links and inputs in its own folder, so real copies go one folder below a
# work folder whose links are resolved.
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

params=()
for assignment in "$@"; do
  params+=(-G "$assignment")
done

# REFERENCE
# The macros stay black boxes and are compared at their pins. Their Liberty view stays out of
# the job, because eqcheck refuses a box that shadows a library cell. A kit cell that the RTL
# instantiates, such as the clock gate of the logic BIST, is read from the kit's Liberty, so
# that both designs hold the same cell and its pins are compared.
cd "$root" || exit 1
[ -f "$filelist" ] || fail "no file list $filelist"
sources=$(grep -v '^#' "$filelist")
box_args=()
box_sources=()
for macro in $macros; do
  box_args+=(--blackbox "${macro%%=*}")
  box_sources+=("${macro#*=}")
done
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
# shellcheck disable=SC2086
gatesyn ref --top "$module" "${params[@]}" "${lib_args[@]}" "${box_args[@]}" --ignore-assertions \
  --findings "$work/in/findings.txt" -o "$work/in/ref.v" \
  $sources "${box_sources[@]}" >"$work/ref.log" 2>&1 \
  || fail "no reference, see $work/ref.log"
if grep -q '^stop' "$work/in/findings.txt"; then
  fail "reference stopped, see $work/in/findings.txt"
fi

# JOB
cat >"$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$module'
verilog_design2_top: '$module'
liberty_files:
$(printf "  - '%s'\n" "${libs[@]}")
mode: replace
golden_x: free
coarse_cells: true
clock: [clk]
hints: ['in/stages']
threads: $threads
budget_wall_s: $budget_s
report_json: report.json
log_file: eqcheck.log
JOB

# PROOF
cd "$work" || exit 1
eqcheck --config job.yaml >run.log 2>&1
status=$?

summary=$(python3 - "$work/report.json" <<'PY'
import json, sys
try:
    report = json.load(open(sys.argv[1]))
    counted = report["counted"]
    print(f'{report["verdict"]}, {counted["outputs_compared"]} outputs, '
          f'{counted["box_pins_compared"]} macro pins, registers {counted["stores"][0]} '
          f'and {counted["stores"][1]}, {report["resources"]["wall_s"]:.0f} s, '
          f'{report["resources"]["peak_rss_mb"]} MB')
except Exception as error:
    print(f"no readable report ({error})")
PY
)
if [ "$status" -eq 0 ] && grep -q 'Verdict: EQUIVALENT (exit 0)' run.log; then
  echo "PASS  $module: $summary"
  exit 0
fi
fail "exit $status, $summary, see $work/run.log"
