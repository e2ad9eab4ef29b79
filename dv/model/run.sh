#!/usr/bin/env bash
# Build and check the Murphi models of the context cache and the lanes.
# Usage: dv/model/run.sh [build-dir]
set -euo pipefail

model_dir=$(cd "$(dirname "$0")" && pwd)
build_dir=${1:-$(mktemp -d)}
limit=${MODEL_TIMEOUT:-300}
mkdir -p "$build_dir"

# Model name and its deadlock mode. The cache model ends in a terminal state, so it uses
# "stuck" plus a liveness property. The lanes model restarts from reset at the end, so
# the default stuttering check applies. The order model has a clock rule that is always
# enabled, so it relies on its liveness property.
models=("gv_cache stuck" "gv_lanes stuttering" "gv_order stuck")

status=0
for entry in "${models[@]}"; do
  read -r name mode <<<"$entry"
  rumur --quiet --deadlock-detection "$mode" --pack-state off \
    --output "$build_dir/$name.c" "$model_dir/$name.m"
  cc -O2 -mcx16 -o "$build_dir/$name" "$build_dir/$name.c" -lpthread

  start=$(date +%s)
  if timeout "$limit" "$build_dir/$name" >"$build_dir/$name.log" 2>&1; then
    result=pass
  else
    result=FAIL
    status=1
  fi
  elapsed=$(($(date +%s) - start))

  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$build_dir/$name.log" || true)
  echo "$name: $result in ${elapsed}s (${states:-no summary, see $build_dir/$name.log})"
  if [ "$result" = FAIL ]; then
    grep -E 'failed|deadlock|not hit|error' "$build_dir/$name.log" | grep -v '^\s*thread' | head -5 || true
  fi
done
exit "$status"
