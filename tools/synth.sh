#!/usr/bin/env bash
# Synthesis of each unit and of the whole design at the ASAP7 slow corner
set -euo pipefail
out=${1:-build/synth}
mkdir -p "$out"

# Libraries, standard cells first
source "$(dirname "$0")/asap7_libs.sh"
libs=()
for file in "${lib_files[@]}"; do
  libs+=(--lib "$file")
done
dont_use=(--dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*DC*')
# Gate the clocks of enable banks with the library's clock gate instead of an enable multiplexer per bit
gating=(--clock-gating --clock-gate-bits "${SYNTH_GATE_BITS:-2:32}")
# Keep macros whose outputs nothing reads, as the reference of the equivalence check does
rules=(--keep-macros)
source "$(dirname "$0")/unit_sources.sh"

# Units: top and file list, with -G words for parameters of the top
# An entry named top@label is a second build of top, reported under that name and written as top_label.v.
units=(
  "gva_aes_ctr rtl/aes/gva_aes_ctr.f"
  "gva_ghash rtl/ghash/gva_ghash.f"
  "gva_rx_parse rtl/rx_parse/gva_rx_parse.f"
  "gva_xlate rtl/xlate/gva_xlate.f"
  "gva_tx_order rtl/tx_order/gva_tx_order.f"
  "gva_read_dir rtl/np_track/gva_np_track.f rtl/cpl_buf/gva_cpl_buf.f"
  "gva_read_dir@sealed -GSEALED_READS=1 rtl/np_track/gva_np_track.f rtl/cpl_buf/gva_cpl_buf.f"
  "gva_svc rtl/seal/gva_seal_pkg.sv rtl/svc/gva_svc.f"
  "gva_keys rtl/seal/gva_seal_pkg.sv rtl/aes/gva_aes_ctr.f rtl/keys/gva_keys.f"
  "gva_seal rtl/np_track/gva_read_pkg.sv rtl/aes/gva_aes_ctr.f rtl/ghash/gva_ghash.f rtl/seal/gva_seal.f"
  "gva_copy rtl/seal/gva_seal_pkg.sv rtl/copy/gva_copy.f"
  "gva_bridge_glue rtl/seal/gva_seal_pkg.sv rtl/top/gva_bridge_glue.sv"
  "gva_bridge rtl/gva_bridge.f"
)
[ $# -ge 2 ] && units=("${@:2}")

report=$out/report.txt
: >"$report"
status=0
for entry in "${units[@]}"; do
  read -r name lists <<<"$entry"
  top=${name%%@*}
  # A name top@label writes top_label.v
  file=${name//@/_}
  # shellcheck disable=SC2086
  if ! unit_sources "$top" $lists; then
    status=1
    continue
  fi
  args=("${unit_args[@]}")
  echo "synth: $name"

  # Keep the inner stages and the clock gates' hints for the equivalence check when asked
  stages=()
  [ "${SYNTH_STAGES:-0}" = 1 ] && stages=(--hints "$out/$file.stages")

  # The whole design takes effort 3: at the default effort 2 its estimate missed the clock by
  # 11 ps on a path from the enclave link status, which reaches every unit
  effort=()
  [ "$top" = gva_bridge ] && effort=(--effort 3)

  if ! gatesyn --top "$top" "${libs[@]}" "${dont_use[@]}" "${gating[@]}" "${rules[@]}" --sdc syn/gva.sdc --threads "${SYNTH_THREADS:-$(nproc)}" \
    ${stages[@]+"${stages[@]}"} ${effort[@]+"${effort[@]}"} -o "$out/$file.v" "${args[@]}" >"$out/$file.log" 2>&1; then
    echo "synth: $name failed, see $out/$file.log"
    status=1
    continue
  fi
  line=$(grep -E '\[FLOW-040\]' "$out/$file.log" || true)
  [ -n "$line" ] || { echo "synth: $name: no result line in the log"; status=1; continue; }
  cells=$(sed -E 's/.*FLOW-040\] ([0-9]+) cells.*/\1/' <<<"$line")
  slack=$(sed -E 's/.* ([-0-9]+) ps to spare.*/\1/; s/.*missed by ([0-9]+) ps.*/-\1/' <<<"$line")
  path=$(grep -E '\[FLOW-046\]' "$out/$file.log" | sed -E 's/.*runs from (.*); report_estimate.*/\1/' || true)
  flops=$(grep -cE '^\s*DFF[A-Za-z0-9]*_ASAP7' "$out/$file.v" || true)
  printf '%-20s %8s cells %7s flops  slack %s ps  worst path %s\n' "$name" "$cells" "$flops" "$slack" \
    "${path:-not reported}" |
    tee -a "$report"
  # A negative estimate misses the clock; the layout, which times the routed unit, sets
  # SYNTH_CHECK_SLACK=0 and judges the routed slack instead
  if [ "${SYNTH_CHECK_SLACK:-1}" = 0 ]; then
    :
  elif ! [[ $slack =~ ^-?[0-9]+$ ]]; then
    echo "synth: $name: unparsed slack in the result line: $line"
    status=1
  elif [ "$slack" -lt 0 ]; then
    echo "synth: $name misses the clock by $(( -slack )) ps"
    status=1
  fi
done
exit $status
