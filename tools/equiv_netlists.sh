#!/usr/bin/env bash
# Equivalence of the routed netlist with the synthesized one
set -euo pipefail
[ $# -ge 3 ] || { echo "usage: equiv_netlists.sh SYNTHESIZED ROUTED WORK_FOLDER [TOP]"; exit 1; }
golden=$1
netlist=$2
work=$3
top=${4:-gva_bridge}
budget=${EQUIV_NETLISTS_BUDGET_S:-1800}
for file in "$golden" "$netlist"; do
  [ -f "$file" ] || { echo "equiv_netlists: netlist $file is missing"; exit 1; }
done
# Slow-corner libraries as in synthesis, macros last
source "$(dirname "$0")/asap7_libs.sh"

# Lay out a real work folder with the inputs one level below, as eqcheck needs
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$golden" "$work/in/synth.v"
cp "$netlist" "$work/in/routed.v"

# Write the job: both sides are netlists of library cells, compared register by register
{
  echo "input_paths: ['in/synth.v', 'in/routed.v']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["
  printf "'%s', " "${lib_files[@]}" | sed 's/, $//'
  echo "]"
  echo "registers: paired"
  echo "clock: ['clk']"
  echo "threads: ${EQUIV_THREADS:-2}"
  echo "budget_wall_s: $budget"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
} >"$work/job.yaml"

# Prove it; only exit 0 is a pass
echo "equiv_netlists: proving $(basename "$netlist") against $(basename "$golden"), budget $budget s"
start=$(date +%s)
status=0
(cd "$work" && eqcheck --config job.yaml) >"$work/eqcheck.out" 2>&1 || status=$?
elapsed=$(( $(date +%s) - start ))
tail -n 2 "$work/eqcheck.out"
case $status in
  0) echo "equiv_netlists: equivalent, $elapsed s" ;;
  1) echo "equiv_netlists: NOT equivalent, $elapsed s, see $work/eqcheck.out" ;;
  2) echo "equiv_netlists: no answer within the budget, $elapsed s, which is not a pass" ;;
  *) echo "equiv_netlists: eqcheck could not run (exit $status), see $work/eqcheck.out" ;;
esac
exit $status
