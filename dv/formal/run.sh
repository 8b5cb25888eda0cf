#!/usr/bin/env bash
# Run every formal proof and pass only when each one is proven
set -u

out_dir=${1:-build/formal}
script_dir=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out_dir"
out_dir=$(cd "$out_dir" && pwd)

if ! command -v sby > /dev/null; then
  echo "formal: sby is not installed" >&2
  exit 1
fi

failed=0
shopt -s nullglob
proofs=("$script_dir"/*.sby)
if [ ${#proofs[@]} -eq 0 ]; then
  echo "formal: no proofs found in $script_dir" >&2
  exit 1
fi

for proof in "${proofs[@]}"; do
  name=$(basename "$proof" .sby)
  work="$out_dir/$name"
  echo "formal: $name running"
  start=$(date +%s)

  # Run the proof from its own folder, so that its file paths resolve
  (cd "$script_dir" && sby -f -d "$work" "$proof" > "$out_dir/$name.log" 2>&1)
  seconds=$(( $(date +%s) - start ))

  # Take the result only from the status file that sby writes at the end
  status="UNKNOWN"
  if [ -f "$work/status" ]; then
    status=$(awk 'NR == 1 { print $1 }' "$work/status")
  fi
  if [ "$status" = "PASS" ]; then
    echo "formal: $name PASS in ${seconds} s"
  else
    echo "formal: $name ${status:-UNKNOWN} in ${seconds} s (log in $out_dir/$name.log)"
    grep -E "failed assertion|summary:.*(FAIL|UNKNOWN|ERROR)" "$out_dir/$name.log" | sed 's/^/formal:   /'
    failed=1
  fi
done

if [ "$failed" -ne 0 ]; then
  echo "formal: some proofs did not pass"
  exit 1
fi
echo "formal: every proof passed"
