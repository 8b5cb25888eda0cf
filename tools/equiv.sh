#!/usr/bin/env bash
# Equivalence of a netlist of the whole bridge with the RTL
set -euo pipefail
[ $# -ge 3 ] || { echo "usage: equiv.sh NETLIST STAGES_FOLDER WORK_FOLDER [TOP SOURCES..]"; exit 1; }
netlist=$1
stages=$2
work=$3
top=${4:-gva_bridge}
sources=("${@:5}")
[ ${#sources[@]} -gt 0 ] || sources=(-f rtl/gva_bridge.f)
budget=${EQUIV_BUDGET_S:-3600}
[ -f "$netlist" ] || { echo "equiv: netlist $netlist is missing"; exit 1; }
[ -d "$stages" ] || { echo "equiv: stages folder $stages is missing"; exit 1; }
# Slow-corner libraries as in synthesis, macros last
source "$(dirname "$0")/asap7_libs.sh"

# Lay out a real work folder with the inputs one level below, as eqcheck needs
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

# Write the reference from the RTL
echo "equiv: writing the reference of $top"
lib_args=()
for file in "${lib_files[@]}"; do
  lib_args+=(--lib "$file")
done
if ! gatesyn ref --top "$top" "${lib_args[@]}" -o "$work/in/ref.v" \
  --findings "$work/in/findings.txt" "${sources[@]}" >"$work/ref.log" 2>&1; then
  echo "equiv: the reference could not be written, see $work/ref.log"
  exit 1
fi

# Write the job
# The pulse rule stops at the reset synchronizer, whose register finds no partner of its own
# under free registers (exit 2 after 1,647 s on the whole bridge). It is replaced by controls:
# plain, which demands clocks through buffers and clock gates only, and clears from the synchronizer.
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["
  printf "'%s', " "${lib_files[@]}" | sed 's/, $//'
  echo "]"
  echo "mode: replace"
  echo "golden_x: ${EQUIV_GOLDEN_X:-free}"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "control_rule: off"
  echo "controls: plain"
  echo "hints: ['in/stages']"
  # From reset: the runs start with rst_n low for three clocks
  if [ "${EQUIV_RESET:-0}" = 1 ]; then
    echo "reset: {rst_n: 0}"
    echo "reset_cycles: 3"
  fi
  echo "threads: ${EQUIV_THREADS:-2}"
  echo "budget_wall_s: $budget"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
} >"$work/job.yaml"

# Prove it; only exit 0 is a pass
echo "equiv: proving $(basename "$netlist") against the RTL, budget $budget s"
start=$(date +%s)
status=0
(cd "$work" && eqcheck --config job.yaml) >"$work/eqcheck.out" 2>&1 || status=$?
elapsed=$(( $(date +%s) - start ))
tail -n 5 "$work/eqcheck.out"
case $status in
  0) echo "equiv: equivalent, $elapsed s" ;;
  1) echo "equiv: NOT equivalent, $elapsed s, see $work/eqcheck.out" ;;
  2) echo "equiv: no answer within the budget, $elapsed s, which is not a pass" ;;
  *) echo "equiv: eqcheck could not run (exit $status), see $work/eqcheck.out" ;;
esac
exit $status
