#!/usr/bin/env bash
set -uo pipefail

cd "$(dirname "$0")/.."

builds=("$@")
[[ ${#builds[@]} -gt 0 ]] || builds=(default rx4 rx8 range256 range512 list64)

# Shared modules that the top may not instantiate, each linted on its own
primitives=(sgr_ram_1p sgr_ram_1r1w sgr_fifo sgr_skid sgr_secded_enc sgr_secded_dec sgr_cmul)

failed=()
check() {
  local name=$1
  shift
  if ! "$@"; then
    failed+=("$name")
  fi
}

for build in "${builds[@]}"; do
  list=rtl/sgr_$build.f
  echo "lint $build"
  check "verilator $build" verilator --lint-only -Wall --quiet rtl/lint_waivers.vlt -f "$list" --top-module sgr_top
  check "slang $build" slang --quiet -Werror -f "$list"
done

for top in "${primitives[@]}"; do
  echo "lint $top"
  check "verilator $top" verilator --lint-only -Wall --quiet rtl/lint_waivers.vlt -f rtl/sgr_default.f --top-module "$top"
done

if [[ ${#failed[@]} -gt 0 ]]; then
  echo "lint failed: ${failed[*]}"
  exit 1
fi
echo "lint clean"
