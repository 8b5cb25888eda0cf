#!/usr/bin/env bash
# Run the formal proofs
set -u

out_dir=${1:-build/formal}
script_dir=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out_dir"
out_dir=$(cd "$out_dir" && pwd)

if ! command -v sby > /dev/null; then
  echo "formal: sby is not installed" >&2
  exit 1
fi

# Choose the tasks
# The unbounded proofs run for up to 20 minutes each, so they run only on request.
tasks=(bmc)
if [ "${FORMAL_PROVE:-0}" = "1" ]; then
  tasks+=(prove)
fi

shopt -s nullglob
proofs=("$script_dir"/*.sby)
if [ ${#proofs[@]} -eq 0 ]; then
  echo "formal: no proofs found in $script_dir" >&2
  exit 1
fi

failed=0
run_start=$(date +%s)
for proof in "${proofs[@]}"; do
  name=$(basename "$proof" .sby)
  for task in "${tasks[@]}"; do
    run="${name}_${task}"
    work="$out_dir/$run"
    log="$out_dir/$run.log"

    # Refuse a proof that lacks the task
    if ! awk -v task="$task" '
        /^\[/ { in_tasks = ($0 == "[tasks]") ; next }
        in_tasks && $1 == task { found = 1 }
        END { exit !found }' "$proof"; then
      echo "formal: $run MISSING (no $task task in $(basename "$proof"))"
      failed=1
      continue
    fi

    echo "formal: $run running"
    start=$(date +%s)

    # Run the task from the proof's own folder, so that its file paths resolve
    (cd "$script_dir" && sby -f -d "$work" "$proof" "$task" > "$log" 2>&1)
    code=$?
    seconds=$(( $(date +%s) - start ))

    # Take the result only from the status file that sby writes at the end
    status="UNKNOWN"
    if [ -f "$work/status" ]; then
      status=$(awk 'NR == 1 { print $1 }' "$work/status")
    fi
    if [ "$status" = "PASS" ] && [ "$code" -eq 0 ]; then
      echo "formal: $run PASS in ${seconds} s"
    else
      echo "formal: $run ${status:-UNKNOWN} (exit $code) in ${seconds} s, log in $log"
      grep -E "failed assertion|Assert failed|summary:.*(FAIL|UNKNOWN|ERROR|TIMEOUT)" "$log" |
        sed 's/^/formal:   /'
      failed=1
    fi
  done
done

total=$(( $(date +%s) - run_start ))
if [ "$failed" -ne 0 ]; then
  echo "formal: some tasks did not pass (${total} s)"
  exit 1
fi
echo "formal: every task passed: ${tasks[*]} (${total} s)"
if [ "${FORMAL_PROVE:-0}" != "1" ]; then
  echo "formal: bmc results are bounded, set FORMAL_PROVE=1 for the unbounded proofs"
fi
