# Sources of one unit for gatesyn, sourced by synth.sh and pnr.sh
# unit_sources TOP WORDS.. sets unit_args to the common files and the unit's words: -G words as
# they are, single .sv files as they are, and file lists behind -f. gva_bridge's own list holds the
# common files. It returns 1 and names the file when a source is missing.
unit_common=(rtl/common/gva_pkg.sv rtl/common/gva_copy_pkg.sv rtl/common/gva_fifo.sv rtl/common/gva_fifo_ram.sv
  rtl/common/gva_ram_1r1w.sv rtl/common/gva_ram_sp.sv rtl/common/gva_reset_sync.sv rtl/common/gva_clock_gate.sv)
unit_sources() {
  local top=$1 word
  shift
  unit_args=()
  for word in "$@"; do
    case "$word" in
      -G*) unit_args+=("$word"); continue ;;
    esac
    [ -f "$word" ] || { echo "$top: source $word is missing"; return 1; }
    case "$word" in
      *.sv) unit_args+=("$word") ;;
      *) unit_args+=(-f "$word") ;;
    esac
  done
  [ "$top" = gva_bridge ] || unit_args=("${unit_common[@]}" "${unit_args[@]}")
  return 0
}
