#!/usr/bin/env bash
# Line and branch coverage with Verilator
set -euo pipefail

out=${1:-build/coverage}
jobs=${JOBS:-$(nproc)}
run_timeout=${COVERAGE_TIMEOUT:-1800}
unit_builds_at_once=${COVERAGE_UNIT_BUILDS:-3}
threshold=${COVERAGE_THRESHOLD:-90}
exclusions=dv/scripts/coverage_exclusions.txt
vlt_options=(--binary --timing --assert --coverage-line --coverage-user -Wno-fatal -Wno-lint -Wno-style
  -CFLAGS -O0 --x-assign unique --x-initial unique --output-split 20000 --output-split-cfuncs 2000
  dv/scripts/coverage_scope.vlt)
start=$(date +%s)

# Check the tools
for tool in verilator verilator_coverage timeout awk; do
  if ! command -v "$tool" >/dev/null; then
    echo "coverage: $tool not found" >&2
    exit 1
  fi
done
if [[ ! -f $exclusions ]]; then
  echo "coverage: exclusion list $exclusions not found" >&2
  exit 1
fi
rm -rf "$out"
mkdir -p "$out/logs" "$out/dat" "$out/build"

# Collect the builds and runs
# Every Verilator unit test runs, and every top-level test of the simulator's list runs once, with its
# own options and first seed. Runs from a random start state are left to the simulator.
unit_builds=()
runs=()
known=" "
declare -A top_seen
while read -r name simulator filelist top rest; do
  if [[ -z $name || $name == \#* ]]; then
    continue
  fi
  if [[ $simulator == vlt && $filelist == dv/unit/*/*.f ]]; then
    [[ " ${unit_builds[*]} " == *" $filelist:$top "* ]] || unit_builds+=("$filelist:$top")
  elif [[ $simulator != sim || $filelist != dv/tb/tb.f || " $rest " == *" random-init "* ]]; then
    continue
  fi
  plusargs=""
  seed=""
  test=""
  limit=0
  for word in $rest; do
    case $word in
      +test=*) test=${word#+test=} ;;&
      +watchdog=*) limit=${word#+watchdog=} ;;&
      +*) plusargs+=" $word" ;;
      seed=*) [[ -n $seed ]] || seed=${word#seed=} ;;
    esac
  done
  if [[ $filelist == dv/tb/tb.f ]]; then
    if [[ -z $test || -n ${top_seen[$test]:-} ]]; then
      continue
    fi
    top_seen[$test]=1
    top=tb_gva_bridge
    [[ " $rest " == *" known "* || " $rest " == *" known-vlt "* ]] && known+="$name "
  fi
  # Start the throughput tests first, which run longest, then the others by their watchdog limit
  [[ $name == *perf* ]] && limit=$((limit + 1000000000))
  runs+=("$limit|$name|$top|$plusargs|${seed:-1}")
done <dv/tests.list
if ((${#runs[@]} == 0)); then
  echo "coverage: no test selected" >&2
  exit 1
fi

# Build one testbench with coverage
build() {
  local filelist=$1 top=$2 jobs=$3
  echo "coverage: building $top"
  if ! verilator "${vlt_options[@]}" -j "$jobs" -f "$filelist" --top-module "$top" -Mdir "$out/build/$top" \
    -o "V$top" >"$out/logs/build_$top.log" 2>&1; then
    echo "coverage: FAIL build of $top, see $out/logs/build_$top.log"
    return 1
  fi
  echo "coverage: built $top in $(($(date +%s) - start)) s from the start"
}

# Run one test and check its result line
run_test() {
  local name=$1 top=$2 plusargs=$3 seed=$4 log=$out/logs/$1.log
  local binary=$out/build/$top/V$top fail=FAIL
  # A listed known issue still counts its coverage, and its failure is reported but not counted
  [[ $known == *" $name "* ]] && fail="KNOWN-ISSUE FAIL"
  if [[ ! -x $binary ]]; then
    echo "coverage: FAIL $name (no binary)"
    return 1
  fi
  local code=0 begin
  begin=$(date +%s)
  # shellcheck disable=SC2086
  timeout "$run_timeout" "$binary" "+verilator+seed+$seed" +verilator+rand+reset+2 "+seed=$seed" $plusargs \
    "+verilator+coverage+file+$out/dat/$name.dat" >"$log" 2>&1 || code=$?
  if [[ ! -s $out/dat/$name.dat ]]; then
    echo "coverage: $fail $name (no coverage file, exit code $code), see $log"
    [[ $fail == FAIL ]] && return 1
    return 0
  fi
  local result
  result=$(grep -E '^(\S+:\s+)?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1 || true)
  if ((code != 0)) || [[ ! $result =~ ([0-9]+)\ passed,\ ([0-9]+)\ failed ]] ||
    ((BASH_REMATCH[2] != 0 || BASH_REMATCH[1] == 0)); then
    echo "coverage: $fail $name (exit code $code, ${result:-no result line}), see $log"
    [[ $fail == FAIL ]] && return 1
    return 0
  fi
  echo "coverage: PASS $name (${result##*: }, $(($(date +%s) - begin)) s)"
}

# Run every test side by side, longest first
# Each run leaves its exit code in a file, because the shell may have reaped a run that ended
# early by the time it is waited for, and a wait for it then fails without its status.
run_all() {
  local limit name top plusargs seed failures=0 status
  mkdir -p "$out/status"
  while IFS='|' read -r limit name top plusargs seed; do
    while (($(jobs -rp | wc -l) >= jobs)); do
      sleep 1
    done
    (
      code=0
      run_test "$name" "$top" "$plusargs" "$seed" || code=$?
      echo "$code" >"$out/status/$name"
    ) &
  done < <(printf '%s\n' "${runs[@]}" | sort -t'|' -k1,1nr)
  wait || true
  while IFS='|' read -r limit name top plusargs seed; do
    status=$(cat "$out/status/$name" 2>/dev/null || echo missing)
    if [[ $status != 0 ]]; then
      [[ $status == missing ]] && echo "coverage: FAIL $name (no exit status)"
      failures=$((failures + 1))
    fi
  done < <(printf '%s\n' "${runs[@]}")
  return "$failures"
}

# Start the top-level build first, because it is the longest, and build the unit testbenches beside it
failed=0
echo "coverage: ${#runs[@]} runs on $jobs jobs"
build dv/tb/tb.f tb_gva_bridge "$jobs" &
top_build=$!
unit_failed=0
pids=()
for entry in "${unit_builds[@]}"; do
  while (($(jobs -rp | wc -l) > unit_builds_at_once)); do
    sleep 1
  done
  build "${entry%%:*}" "${entry#*:}" 2 &
  pids+=("$!")
done
for pid in "${pids[@]}"; do
  wait "$pid" || unit_failed=$((unit_failed + 1))
done
wait "$top_build" || failed=$((failed + 1))
run_all || failed=$((failed + $?))
failed=$((failed + unit_failed))

# Merge the runs and annotate the sources
dats=("$out"/dat/*.dat)
if [[ ! -e ${dats[0]} ]]; then
  echo "coverage: no coverage file was written" >&2
  exit 1
fi
echo "coverage: merging ${#dats[@]} coverage files"
verilator_coverage --write "$out/merged.dat" "${dats[@]}"
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat"
verilator_coverage --annotate "$out/annotated" --annotate-all "$out/merged.dat" >"$out/logs/annotate.log"

# Count line and branch points per RTL file
# Instances of one module are folded together, so a point counts as hit when any instance hit it.
find rtl -name '*.sv' -not -path 'rtl/macros/*' | sort >"$out/rtl_files.txt"
awk -v files="$out/files.txt" -v units="$out/units.txt" -v exclusions="$exclusions" '
  BEGIN {
    while ((getline entry < exclusions) > 0) {
      if (entry ~ /^[ \t]*(#|$)/) continue
      split(entry, field, /[ \t]+/)
      if (field[1] ~ /^dv\/sva\/.*:[0-9]+$/ && field[2] != "") continue
      if (field[1] !~ /^rtl\/.*:[0-9]+$/ || field[2] == "") {
        print "coverage: unparsed exclusion line: " entry > "/dev/stderr"
        bad_exclusions = 1
        exit 2
      }
      excluded[field[1]] = 1
    }
  }
  FNR == NR { order[++count] = $0; next }
  /^C / {
    hits = $NF
    text = $0
    sub(/^C \047/, "", text)
    sub(/\047 [0-9]+$/, "", text)
    split(text, pairs, "\001")
    delete point
    for (i in pairs) {
      split(pairs[i], pair, "\002")
      point[pair[1]] = pair[2]
    }
    if (point["f"] !~ /^rtl\// || point["f"] ~ /^rtl\/macros\//) next
    if (point["t"] != "line" && point["t"] != "branch") next
    if ((point["f"] ":" point["l"]) in excluded) { excluded_points++; next }
    key = point["t"] SUBSEP point["f"] SUBSEP point["l"] SUBSEP point["n"] SUBSEP point["o"]
    total[key] += hits
    next
  }
  function percent(hit, all) { return all ? sprintf("%6.1f%%", 100 * hit / all) : "    n/a" }
  END {
    if (bad_exclusions) exit 2
    for (key in total) {
      split(key, part, SUBSEP)
      points[part[1], part[2]]++
      if (total[key] > 0) points_hit[part[1], part[2]]++
    }
    format = "%-40s %8s %7s %10s %8s\n"
    printf format, "file", "line pts", "line %", "branch pts", "branch %" > files
    for (i = 1; i <= count; i++) {
      file = order[i]
      split(file, part, "/")
      unit = part[2]
      printf format, file, points["line", file] + 0, percent(points_hit["line", file], points["line", file]),
        points["branch", file] + 0, percent(points_hit["branch", file], points["branch", file]) > files
      unit_points["line", unit] += points["line", file]; unit_hit["line", unit] += points_hit["line", file]
      unit_points["branch", unit] += points["branch", file]; unit_hit["branch", unit] += points_hit["branch", file]
      if (!(unit in unit_seen)) { unit_seen[unit] = 1; unit_order[++unit_count] = unit }
    }
    printf format, "unit", "line pts", "line %", "branch pts", "branch %" > units
    for (i = 1; i <= unit_count; i++) {
      unit = unit_order[i]
      printf format, "rtl/" unit, unit_points["line", unit], percent(unit_hit["line", unit], unit_points["line", unit]),
        unit_points["branch", unit], percent(unit_hit["branch", unit], unit_points["branch", unit]) > units
      all_lines += unit_points["line", unit]; all_lines_hit += unit_hit["line", unit]
      all_branches += unit_points["branch", unit]; all_branches_hit += unit_hit["branch", unit]
    }
    printf format, "total", all_lines, percent(all_lines_hit, all_lines), all_branches,
      percent(all_branches_hit, all_branches) > units
    printf "excluded points: %d\n", excluded_points + 0 > units
    if (!all_lines) exit 1
  }
' "$out/rtl_files.txt" "$out/merged.dat" || {
  echo "coverage: no RTL coverage point found in $out/merged.dat" >&2
  exit 1
}

# Print the summary and flag low figures
echo "coverage: per-file figures in $out/files.txt, annotated sources in $out/annotated"
cat "$out/units.txt"
awk -v limit="$threshold" 'NR > 1 && $1 != "total" && $1 != "excluded" &&
  (($3 != "n/a" && $3 + 0 < limit) || ($5 != "n/a" && $5 + 0 < limit)) { print "coverage: below " limit "%: " $1 }' \
  "$out/units.txt"
echo "coverage: finished in $(($(date +%s) - start)) s"
if ((failed)); then
  echo "coverage: $failed builds or runs failed" >&2
  exit 1
fi

# Check the test plan's cover points
cover_file=dv/sva/gva_bridge_cover.sv
if ! awk -v cover_file="$cover_file" -v report="$out/cover_points.txt" -v exclusions="$exclusions" '
  BEGIN {
    while ((getline entry < exclusions) > 0) {
      split(entry, field, /[ \t]+/)
      if (field[1] ~ /^dv\/sva\//) known[field[1]] = 1
    }
  }
  /^C / {
    hits = $NF
    text = $0
    sub(/^C \047/, "", text)
    sub(/\047 [0-9]+$/, "", text)
    split(text, pairs, "\001")
    delete point
    for (i in pairs) {
      split(pairs[i], pair, "\002")
      point[pair[1]] = pair[2]
    }
    if (point["t"] != "user" || point["f"] != cover_file) next
    key = point["l"] " " point["h"]
    total[key] += hits
  }
  END {
    for (key in total) {
      points++
      split(key, part, " ")
      if (total[key] > 0) hit++
      else if ((cover_file ":" part[1]) in known) {
        listed++
        print "coverage: KNOWN-ISSUE cover point not reached: " cover_file ":" key
      } else print "coverage: cover point not reached: " cover_file ":" key
      print key, total[key] > report
    }
    printf "coverage: %d of %d cover points of the test plan reached, %d listed as known issues\n", hit, points, listed
    exit !(points > 0 && hit + listed == points)
  }' "$out/merged.dat"; then
  echo "coverage: FAIL a cover point of the test plan was not reached, or none was found" >&2
  exit 1
fi

# Fail below the threshold on the whole RTL
if ! awk -v limit="$threshold" '$1 == "total" { found = 1; ok = ($3 + 0 >= limit && $5 + 0 >= limit) }
  END { exit !(found && ok) }' "$out/units.txt"; then
  echo "coverage: FAIL line or branch coverage of the RTL is below $threshold%" >&2
  exit 1
fi
echo "coverage: line and branch coverage of the RTL are at or above $threshold%"
