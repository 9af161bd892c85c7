#!/usr/bin/env bash
set -uo pipefail

cd "$(dirname "$0")/.."

builds=("$@")
[[ ${#builds[@]} -gt 0 ]] || builds=(default)
macros=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}/platforms/asap7/lib/NLDM

# The RAM macros are read as black boxes from their Liberty views.
export TMPDIR=/tmp
elaborate() {
  local build=$1
  local out=build/elab/$build
  rm -rf "$out"
  mkdir -p "$out"
  yosys -q -l "$out/yosys.log" -p "
    read_liberty -lib $macros/fakeram*.lib $macros/fakeregfile*.lib
    read_slang -D SYNTHESIS -f rtl/sgr_$build.f --top sgr_top
    hierarchy -check -top sgr_top
    proc
    opt_clean
    tee -o $out/latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
    select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
    check -assert
  " >"$out/stdout.log" 2>&1
  echo $? >"$out/status"
}

# BUILDS
# One Yosys run per core
running=0
for build in "${builds[@]}"; do
  if [[ $running -ge ${ELAB_JOBS:-$(nproc)} ]]; then
    wait -n
    running=$((running - 1))
  fi
  running=$((running + 1))
  elaborate "$build" &
done
wait

# REPORT
failed=()
for build in "${builds[@]}"; do
  out=build/elab/$build
  if [[ $(cat "$out/status" 2>/dev/null) == 0 ]]; then
    echo "elab $build: no latch, loop, undriven or multiply driven net"
  else
    cat "$out/stdout.log"
    echo "elab $build: failed, see $out/yosys.log"
    failed+=("$build")
  fi
done
[[ ${#failed[@]} -eq 0 ]]
