#!/usr/bin/env bash
# Model checking of the ordering protocol and the inbound record pipeline
set -euo pipefail

out=${1:-build/model}
limit=${MODEL_TIME_LIMIT:-600}
here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
models=${MODELS:-gva_ordering gva_inbound}
threads=()
if [ -n "${MODEL_THREADS:-}" ]; then
  threads=(--threads "$MODEL_THREADS")
fi

# Check the tools
for tool in rumur gcc timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "model: $tool not found" >&2
    exit 1
  fi
done
mkdir -p "$out"

passed=0
failed=0
for model in $models; do
  echo "model: $model: generating verifier"
  rumur --quiet --deadlock-detection off "${threads[@]}" --output "$out/$model.c" "$here/$model.m"

  echo "model: $model: compiling"
  gcc -O2 -mcx16 -o "$out/$model" "$out/$model.c" -lpthread

  # Run the checker and keep its log
  echo "model: $model: checking (limit ${limit}s)"
  start=$(date +%s)
  status=0
  timeout "$limit" "$out/$model" >"$out/$model.log" 2>&1 || status=$?
  elapsed=$(( $(date +%s) - start ))
  summary=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$out/$model.log" | tail -n 1 | sed 's/^[[:space:]]*//' || true)

  # Pass only on a clean finish with the checker's own verdict
  if [ "$status" -eq 0 ] && grep -q 'No error found' "$out/$model.log" && [ -n "$summary" ]; then
    echo "model: $model: PASS, $summary (${elapsed}s)"
    passed=$((passed + 1))
  else
    if [ "$status" -eq 124 ]; then
      echo "model: $model: FAIL, time limit of ${limit}s reached" >&2
    else
      echo "model: $model: FAIL, exit $status, see $out/$model.log" >&2
      grep -E -A2 'error trace for|violated' "$out/$model.log" | head -n 6 >&2 || true
    fi
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
