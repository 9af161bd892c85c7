#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
build=${SGR_BUILD:-default}
cores=${NUM_CORES:-2}
limit=${UNIT_TIME_LIMIT:-40m}

# Every unit gets its own work folder so runs never share results.
for unit in "$@"; do
  work=$root/build/syn_${unit#sgr_}
  results=$work/results/asap7/${unit}_${build}/base
  flow=(make -C "$work" -f "$flow_home/Makefile"
    DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" NUM_CORES="$cores"
    SGR_TOP="$unit" SGR_BUILD="$build")
  mkdir -p "$work"

  echo "$(date -u +%H:%M:%S) $unit start"

  # The flow stops after the first floorplan stage because its report already
  # holds the slow-corner timing and macro placement is not needed for it.
  TMPDIR=/tmp TERM=${TERM:-dumb} timeout "$limit" \
    "${flow[@]}" "$results/2_1_floorplan.odb" >"$work/flow.log" 2>&1
  status=$?

  if [[ $status -eq 0 ]]; then
    TMPDIR=/tmp timeout "$limit" "${flow[@]}" run RUN_SCRIPT="$root/syn/slack_paths.tcl" \
      RUN_LOG_NAME_STEM=slack_paths >"$work/slack.log" 2>&1
    status=$?
  fi

  echo "$(date -u +%H:%M:%S) $unit exit $status"
done

python3 "$root/syn/unit_summary.py" "$@"
