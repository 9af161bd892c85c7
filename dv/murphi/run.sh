#!/usr/bin/env bash
set -uo pipefail

ROOT=$(cd "$(dirname "$0")/../.." && pwd)
BUILD=$ROOT/build/murphi
mkdir -p "$BUILD"

command -v rumur >/dev/null || { echo "rumur not found (Debian package rumur)"; exit 1; }

if [[ $# -gt 0 ]]; then
  models=("$@")
else
  models=(slot_order port_pipeline)
fi

failed=0
for model in "${models[@]}"; do
  log=$BUILD/$model.log
  if ! rumur --quiet --output "$BUILD/$model.c" "$ROOT/dv/murphi/$model.m" >"$log" 2>&1 ||
     ! cc -O2 -mcx16 -o "$BUILD/$model" "$BUILD/$model.c" -lpthread >>"$log" 2>&1; then
    echo "FAIL $model (build, see $log)"
    failed=1
    continue
  fi

  start=$SECONDS
  timeout 600 "$BUILD/$model" >>"$log" 2>&1
  status=$?
  states=$(sed -n 's/^[[:space:]]*\([0-9]* states\), .*/\1/p' "$log" | tail -n 1)
  if [[ $status -eq 0 ]] && grep -q "No error found" "$log"; then
    echo "PASS $model ($states, $((SECONDS - start)) s)"
  else
    echo "FAIL $model (exit $status, see $log)"
    failed=1
  fi
done
exit $failed
