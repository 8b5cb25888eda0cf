#!/usr/bin/env bash
# Run the formal proofs
set -u

out_dir=${1:-build/formal}
script_dir=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out_dir"
out_dir=$(cd "$out_dir" && pwd)
jobs=${FORMAL_JOBS:-$(nproc)}
known_list="$script_dir/known_undecided.txt"
bounded_list="$script_dir/bounded_only.txt"

if ! command -v sby > /dev/null; then
  echo "formal: sby is not installed" >&2
  exit 1
fi
for list in "$known_list" "$bounded_list"; do
  if [ ! -f "$list" ]; then
    echo "formal: $list is missing" >&2
    exit 1
  fi
done

# Choose the tasks
tasks=(bmc prove)
if [ -n "${FORMAL_TASKS:-}" ]; then
  read -r -a tasks <<< "$FORMAL_TASKS"
fi

shopt -s nullglob
proofs=("$script_dir"/*.sby)
if [ ${#proofs[@]} -eq 0 ]; then
  echo "formal: no proofs found in $script_dir" >&2
  exit 1
fi

# Run one task and write its verdict line
run_task() {
  local proof=$1 task=$2
  local name run work log start code seconds status
  name=$(basename "$proof" .sby)
  run="${name}_${task}"
  work="$out_dir/$run"
  log="$out_dir/$run.log"

  # Refuse a proof that lacks the task, unless it is listed as a bounded check
  if ! awk -v task="$task" '
      /^\[/ { in_tasks = ($0 == "[tasks]") ; next }
      in_tasks && $1 == task { found = 1 }
      END { exit !found }' "$proof"; then
    if [ "$task" = prove ] && grep -qE "^${name}[[:space:]]" "$bounded_list"; then
      echo "formal: $run BOUNDED ONLY (listed in $(basename "$bounded_list"))" > "$out_dir/$run.verdict"
    else
      echo "formal: $run MISSING (no $task task in $(basename "$proof"))" > "$out_dir/$run.verdict"
    fi
    return
  fi

  start=$(date +%s)
  (cd "$script_dir" && sby -f -d "$work" "$proof" "$task" > "$log" 2>&1)
  code=$?
  seconds=$(( $(date +%s) - start ))

  # Take the result only from the status file that sby writes at the end
  status="UNKNOWN"
  if [ -f "$work/status" ]; then
    status=$(awk 'NR == 1 { print $1 }' "$work/status")
  fi
  if [ "$status" = "PASS" ] && [ "$code" -eq 0 ]; then
    echo "formal: $run PASS in ${seconds} s" > "$out_dir/$run.verdict"
  elif [ "$status" != "FAIL" ] && grep -qE "^${run}[[:space:]]" "$known_list"; then
    echo "formal: $run KNOWN-ISSUE UNDECIDED (${status:-UNKNOWN}, exit $code) in ${seconds} s" > "$out_dir/$run.verdict"
  else
    {
      echo "formal: $run ${status:-UNKNOWN} (exit $code) in ${seconds} s, log in $log"
      grep -E "failed assertion|Assert failed|summary:.*(FAIL|UNKNOWN|ERROR|TIMEOUT)" "$log" |
        sed 's/^/formal:   /'
    } > "$out_dir/$run.verdict"
  fi
}

# Time limit of a task in its proof, zero when it has none
task_limit() {
  awk -v task="$2" '
    $1 == task ":" && $2 == "timeout" { print $3; found = 1; exit }
    END { if (!found) print 0 }' "$1"
}

# Order the tasks by time limit, longest first, so that the long ones overlap
queue=()
for proof in "${proofs[@]}"; do
  for task in "${tasks[@]}"; do
    queue+=("$(task_limit "$proof" "$task") $proof $task")
  done
done
mapfile -t queue < <(printf '%s\n' "${queue[@]}" | sort -k1,1nr -k2,2 -k3,3)

# Start the tasks side by side
run_start=$(date +%s)
runs=()
for entry in "${queue[@]}"; do
  read -r limit proof task <<< "$entry"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    sleep 2
  done
  run="$(basename "$proof" .sby)_${task}"
  rm -f "$out_dir/$run.verdict"
  echo "formal: $run running (time limit ${limit} s)"
  run_task "$proof" "$task" &
  runs+=("$run")
done
wait

# Collect the verdicts
failed=0
for run in "${runs[@]}"; do
  if [ ! -f "$out_dir/$run.verdict" ]; then
    echo "formal: $run gave no verdict"
    failed=1
    continue
  fi
  cat "$out_dir/$run.verdict"
  grep -qE "^formal: $run (PASS|KNOWN-ISSUE UNDECIDED|BOUNDED ONLY) " "$out_dir/$run.verdict" || failed=1
done

total=$(( $(date +%s) - run_start ))
if [ "$failed" -ne 0 ]; then
  echo "formal: some tasks did not pass (${total} s)"
  exit 1
fi
echo "formal: every task passed or is a listed undecided proof: ${tasks[*]} (${total} s)"
