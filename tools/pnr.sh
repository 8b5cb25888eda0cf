#!/usr/bin/env bash
# Layout and sign-off of the whole bridge
set -euo pipefail
root=$(pwd)
out=${1:-build/pnr}
[[ $out = /* ]] || out=$root/$out
cores=${PNR_CORES:-4}
flow=$out/flow
[ -d "${FLOW_HOME:-}" ] || { echo "pnr: FLOW_HOME does not name the OpenROAD flow"; exit 1; }
for tool in gatesyn laypnr eqcheck yosys; do
  command -v $tool >/dev/null || { echo "pnr: $tool is missing"; exit 1; }
done
mkdir -p "$out"
start=$(date +%s)

# Synthesize the bridge with the stages that eqcheck reads
if [ "${PNR_SKIP_SYNTH:-0}" = 1 ] && [ -f "$out/synth/gva_bridge.v" ]; then
  echo "pnr: synthesis kept from the last run"
else
  SYNTH_STAGES=1 bash tools/synth.sh "$out/synth" "gva_bridge rtl/gva_bridge.f"
fi

# Prove the synthesized netlist equal to the RTL beside the layout
# The proof runs in a session of its own, so that it can be stopped with its eqcheck when the
# layout fails.
echo "pnr: proving the synthesized netlist against the RTL in the background, log in $out/equiv_rtl.log"
setsid bash tools/equiv.sh "$out/synth/gva_bridge.v" "$out/synth/gva_bridge.stages" "$out/equiv_rtl" \
  >"$out/equiv_rtl.log" 2>&1 &
equiv_pid=$!
trap 'kill -- -$equiv_pid 2>/dev/null || true' INT TERM

# Place and route from the netlist, in a fresh work folder
# Each timed step first gives the port clock clk_ports the latency of the tree at the registers, as
# the constraints ask. PNR_ALIGN_VIRTUAL_CLOCKS=1 on the make line left the latency at 0.
align=()
for step in FLOORPLAN GLOBAL_PLACE RESIZE DETAIL_PLACE REPAIR_TIMING_POST_PLACE CTS GLOBAL_ROUTE DETAIL_ROUTE \
  FINAL_REPORT; do
  align+=("PRE_${step}_TCL=$root/tools/pnr_align.tcl")
done
echo "pnr: layout of gva_bridge on $cores cores, about five minutes per 150,000 cells when the machine is idle"
rm -rf "$flow"
mkdir -p "$flow"
layout_start=$(date +%s)
if ! (cd "$flow" && make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$flow" \
  GVA_NETLIST="$out/synth/gva_bridge.v" OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$cores" \
  "${align[@]}" finish) >"$out/layout.log" 2>&1; then
  echo "pnr: layout failed, see $out/layout.log"
  tail -20 "$out/layout.log"
  kill -- -$equiv_pid 2>/dev/null || true
  exit 1
fi
echo "pnr: layout took $(( $(date +%s) - layout_start )) s"

# Read the sign-off figures
status=0
python3 tools/pnr_summary.py --flow "$flow" --out "$out/summary.txt" || status=1

# Prove the routed netlist equal to the synthesized one, register by register
routed=$(find "$flow/results" -name 6_final.v | head -n 1)
if [ -z "$routed" ]; then
  echo "pnr: the routed netlist 6_final.v is missing"
  status=1
elif ! bash tools/equiv_netlists.sh "$out/synth/gva_bridge.v" "$routed" "$out/equiv_routed"; then
  status=1
fi

# Wait for the proof against the RTL; both proofs together take the routed netlist to the RTL
echo "pnr: waiting for the proof of the synthesized netlist against the RTL"
equiv_status=0
wait $equiv_pid || equiv_status=$?
cat "$out/equiv_rtl.log"
[ $equiv_status -eq 0 ] || status=1

echo "pnr: total $(( $(date +%s) - start )) s"
if [ $status -ne 0 ]; then
  echo "pnr: FAILED, see the lines above"
fi
exit $status
