#!/usr/bin/env bash
# Layout and sign-off of gva_bridge, unit by unit
# Each unit of syn/layout_units.txt is synthesized with the stages that eqcheck reads, proved equal
# to its RTL, laid out by the OpenROAD flow under laypnr from syn/config.mk and syn/gva.sdc, timed
# at each corner alone, checked by pnr_summary.py, and its routed netlist proved equal to the
# synthesized one. The run passes only when every unit passes every check.
set -euo pipefail
root=$(pwd)
out=${1:-build/pnr}
[[ $out = /* ]] || out=$root/$out
cores=${PNR_CORES:-3}
jobs=${PNR_JOBS:-3}
only=${PNR_ONLY:-}
units_file=$root/syn/layout_units.txt
top_file=$root/rtl/top/gva_bridge.sv
[ -d "${FLOW_HOME:-}" ] || { echo "pnr: FLOW_HOME does not name the OpenROAD flow"; exit 1; }
for tool in gatesyn laypnr eqcheck; do
  command -v $tool >/dev/null || { echo "pnr: $tool is missing"; exit 1; }
done
for file in "$units_file" "$top_file"; do
  [ -f "$file" ] || { echo "pnr: $file is missing"; exit 1; }
done
[[ $jobs =~ ^[1-9][0-9]*$ && $cores =~ ^[1-9][0-9]*$ ]] || { echo "pnr: PNR_JOBS and PNR_CORES must be 1 or more"; exit 1; }
source "$root/tools/unit_sources.sh"
mkdir -p "$out/units"
start=$(date +%s)

# Every timed step first gives the port clock clk_ports the latency of the tree at the registers,
# as the constraints ask. PNR_ALIGN_VIRTUAL_CLOCKS=1 on the make line left the latency at 0.
align=()
for step in FLOORPLAN GLOBAL_PLACE RESIZE DETAIL_PLACE REPAIR_TIMING_POST_PLACE CTS GLOBAL_ROUTE DETAIL_ROUTE \
  FINAL_REPORT; do
  align+=("PRE_${step}_TCL=$root/tools/pnr_align.tcl")
done

# One unit: synthesis, the proof against the RTL beside the layout, layout, the timing of each
# corner alone, sign-off figures and the proof of the routed netlist. The last line of DIR/result
# says pass or what failed.
run_unit() {
  local label=$1 top=$2
  shift 2
  local dir=$out/units/$label unit_start failed=()
  unit_start=$(date +%s)
  mkdir -p "$dir"
  echo "pnr: $label ($top) started"
  if ! unit_sources "$top" "$@"; then
    echo "sources missing" >"$dir/result"
    return 0
  fi
  if ! SYNTH_STAGES=1 SYNTH_CHECK_SLACK=0 SYNTH_THREADS=$cores bash tools/synth.sh "$dir/synth" "$top@$label $*" \
    >"$dir/synth.log" 2>&1; then
    cat "$dir/synth.log"
    echo "synthesis failed" >"$dir/result"
    return 0
  fi
  cat "$dir/synth.log"
  local netlist=$dir/synth/${top}_$label.v stages=$dir/synth/${top}_$label.stages

  # The proof against the RTL runs in a session of its own beside the layout, so that it can be
  # stopped with its eqcheck. Where it gives no answer, it is run again from reset: rst_n low for
  # three clocks at the start, as every use of the design begins.
  setsid bash -c 'bash tools/equiv.sh "$@" || { status=$?; [ $status -eq 2 ] || exit $status;
    echo "equiv: no answer with free start states, so the proof is run again from reset";
    EQUIV_RESET=1 bash tools/equiv.sh "${@:1:2}" "${3}_reset" "${@:4}"; }' _ \
    "$netlist" "$stages" "$dir/equiv_rtl" "$top" "${unit_args[@]}" >"$dir/equiv_rtl.log" 2>&1 &
  local equiv_pid=$!
  echo $equiv_pid >"$dir/equiv.pid"

  # Place and route from the netlist, in a fresh work folder
  local flow_args=(-f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$dir/flow"
    GVA_TOP="$top" GVA_LABEL="$label" GVA_NETLIST="$netlist" OPENROAD_EXE="$(command -v laypnr)"
    NUM_CORES="$cores")
  mkdir -p "$dir/flow"
  if ! (cd "$dir/flow" && make "${flow_args[@]}" "${align[@]}" finish) >"$dir/layout.log" 2>&1; then
    echo "pnr: $label: layout failed, see $dir/layout.log"
    tail -20 "$dir/layout.log"
    kill -- -$equiv_pid 2>/dev/null || true
    wait $equiv_pid 2>/dev/null || true
    echo "layout failed" >"$dir/result"
    return 0
  fi

  # Time each corner alone, in the flow's environment; the flow's Makefile runs the session
  # under pipefail, so a session that fails returns non-zero
  local corner
  for corner in WC BC; do
    if ! (cd "$dir/flow" && make "${flow_args[@]}" SIGNOFF_CORNER=$corner RUN_SCRIPT="$root/tools/pnr_corner.tcl" \
      RUN_LOG_NAME_STEM=6_signoff_$corner run) >"$dir/signoff_$corner.log" 2>&1; then
      echo "pnr: $label: the timing session of $corner failed, see $dir/signoff_$corner.log"
      failed+=("$corner timing")
    fi
  done

  # Sign-off figures; a report that is missing or holds an unparsed line fails here
  python3 tools/pnr_summary.py --flow "$dir/flow" --out "$dir/summary.txt" --label "$label" \
    --row "$dir/row.txt" >"$dir/summary.log" 2>&1 || failed+=("sign-off")
  cat "$dir/summary.log"

  # The routed netlist against the synthesized one, register by register
  local routed
  routed=$(find "$dir/flow/results" -name 6_final.v | head -n 1)
  if [ -z "$routed" ]; then
    echo "pnr: $label: the routed netlist 6_final.v is missing"
    failed+=("routed netlist missing")
  elif ! bash tools/equiv_netlists.sh "$netlist" "$routed" "$dir/equiv_routed" "$top" >"$dir/equiv_routed.log" 2>&1; then
    failed+=("routed proof")
  fi
  cat "$dir/equiv_routed.log"

  # The synthesized netlist against the RTL; both proofs together take the routed netlist to the RTL
  local equiv_status=0
  wait $equiv_pid || equiv_status=$?
  cat "$dir/equiv_rtl.log"
  [ $equiv_status -eq 0 ] || failed+=("RTL proof")
  if grep -q "proof is run again from reset" "$dir/equiv_rtl.log" && [ $equiv_status -eq 0 ]; then
    echo "proved from reset" >"$dir/equiv_mode"
  else
    echo "proved from any start state" >"$dir/equiv_mode"
  fi

  echo "pnr: $label took $(( $(date +%s) - unit_start )) s"
  if [ ${#failed[@]} -eq 0 ]; then
    echo "pass" >"$dir/result"
  else
    (IFS=,; echo "failed: ${failed[*]}") >"$dir/result"
  fi
  return 0
}

# Read the unit list; a label may appear once
labels=()
declare -A tops words
while read -r label top rest || [ -n "${label:-}" ]; do
  if [ -z "$label" ] || [ "${label:0:1}" = "#" ]; then
    continue
  fi
  [ -z "${tops[$label]:-}" ] || { echo "pnr: label $label appears twice in $units_file"; exit 1; }
  [ -n "$top" ] || { echo "pnr: label $label names no top module in $units_file"; exit 1; }
  labels+=("$label")
  tops[$label]=$top
  words[$label]=$rest
done <"$units_file"
[ ${#labels[@]} -gt 0 ] || { echo "pnr: $units_file lists no unit"; exit 1; }

# Every module that gva_bridge instantiates has as many unit lines as instances
# The top itself only connects these units, so together they hold every cell of the design.
declare -A instances lines
while read -r module; do
  instances[$module]=$(( ${instances[$module]:-0} + 1 ))
done < <(grep -oE '^\s*gva_[a-z0-9_]+\s+(#\s*\(|u_[a-z0-9_]+\s*\()' "$top_file" | grep -oE 'gva_[a-z0-9_]+')
[ ${#instances[@]} -gt 0 ] || { echo "pnr: no unit instance found in $top_file"; exit 1; }
for label in "${labels[@]}"; do
  lines[${tops[$label]}]=$(( ${lines[${tops[$label]}]:-0} + 1 ))
done
for module in "${!instances[@]}" "${!lines[@]}"; do
  if [ "${instances[$module]:-0}" != "${lines[$module]:-0}" ]; then
    echo "pnr: gva_bridge has ${instances[$module]:-0} instances of $module and $units_file ${lines[$module]:-0} lines"
    exit 1
  fi
done

# Run the units, PNR_JOBS at once with PNR_CORES cores each
stop_all() {
  local pid_file
  for pid_file in "$out"/units/*/equiv.pid; do
    [ -f "$pid_file" ] && kill -- -"$(cat "$pid_file")" 2>/dev/null || true
  done
  for pid in $(jobs -p); do
    kill -- -"$pid" 2>/dev/null || kill "$pid" 2>/dev/null || true
  done
  exit 130
}
trap stop_all INT TERM
echo "pnr: ${#labels[@]} units, $jobs at once with $cores cores each, logs in $out/units/LABEL.log"
run=()
for label in "${labels[@]}"; do
  if [ -n "$only" ] && ! [[ $label =~ $only ]]; then
    continue
  fi
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n || true
  done
  run+=("$label")
  rm -rf "${out:?}/units/$label" "$out/units/$label.log"
  read -r -a unit_words <<<"${words[$label]}"
  setsid bash -c "$(declare -f run_unit unit_sources); $(declare -p out cores root align unit_common); "'run_unit "$@"' \
    _ "$label" "${tops[$label]}" ${unit_words[@]+"${unit_words[@]}"} >"$out/units/$label.log" 2>&1 &
done
wait

# Report the units that were run; a unit without a result failed
status=0
: >"$out/summary.txt"
for label in "${run[@]}"; do
  dir=$out/units/$label
  result="no result"
  [ -f "$dir/result" ] && result=$(tail -n 1 "$dir/result")
  row="-"
  [ -f "$dir/row.txt" ] && row=$(cat "$dir/row.txt")
  [ -f "$dir/equiv_mode" ] && row="$row, RTL $(cat "$dir/equiv_mode")"
  printf '%-18s %-28s %s\n' "$label" "$result" "$row" | tee -a "$out/summary.txt"
  [ "$result" = pass ] || status=1
done
echo "pnr: total $(( $(date +%s) - start )) s"
if [ ${#run[@]} -ne ${#labels[@]} ]; then
  echo "pnr: ${#run[@]} of ${#labels[@]} units were run (PNR_ONLY), which is not a pass"
  status=1
fi
if [ $status -ne 0 ]; then
  echo "pnr: FAILED, see $out/summary.txt and $out/units"
else
  echo "pnr: every unit passed every check"
fi
exit $status
