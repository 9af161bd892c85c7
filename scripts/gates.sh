#!/usr/bin/env bash
set -uo pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
cd "$ROOT"

usage="usage: gates.sh sim|reset <netlist> <test.f or testbench.sv> [build]"
mode=${1:?$usage}
netlist=$(realpath -e "${2:?$usage}") || {
  echo "FAIL no netlist $2"
  exit 2
}
target=${3:?$usage}
build=${4:-default}
cells=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell
tag=$(basename "$(dirname "$(dirname "$netlist")")")
work=$ROOT/build/gates/$tag

fail() {
  echo "FAIL gates $mode $target ($1)"
  exit "${2:-1}"
}

[[ -f $target ]] || fail "no such file" 2
[[ -f $cells/empty.v ]] || fail "no cell models in $cells" 2
mkdir -p "$work"

# Build list items, nested lists inlined
flatten() {
  local line
  while read -r line || [[ -n $line ]]; do
    if [[ $line =~ ^-f[[:space:]]+(.*)$ ]]; then
      flatten <"${BASH_REMATCH[1]}"
    else
      echo "$line"
    fi
  done
}

[[ -f rtl/sgr_$build.f ]] || fail "no build list rtl/sgr_$build.f" 2
items=$(flatten <"rtl/sgr_$build.f")
defines=$(grep '^+define+' <<<"$items")
packages=$(grep '_pkg\.sv$' <<<"$items")
module=$(sed -n 's/^module[[:space:]]\+\([A-Za-z0-9_]\+\).*/\1/p' "$netlist" | head -n 1)
[[ -n $module ]] || fail "no module in $netlist" 2

# The netlist stands in for the RTL of its own module. The packages stay,
# because the testbenches take their types and widths from them.
models=("$netlist" "$cells"/*RVT*.v "$cells/empty.v" "$ROOT"/dv/unit/common/asap7/*.sv)

case $mode in
  sim)
    # A build list of the netlist in a tree of its own, which run_test.sh
    # takes instead of rtl/. The test's own build must name the same list.
    tree=$work/rtl
    rm -rf "$tree"
    mkdir -p "$tree"
    ln -s "$ROOT"/rtl/*.svh "$tree"/
    # A unit netlist runs inside the RTL of the rest of the block.
    {
      grep -v -e '^+incdir+' -e "^rtl/$module\.sv\$" <<<"$items" | sed "s#^rtl/#$ROOT/rtl/#"
      echo "+incdir+rtl"
      printf '%s\n' "${models[@]}"
    } >"$tree/sgr_$build.f"

    # The model is compiled in several parts instead of one file, so that the
    # code of a large netlist does not go through one compiler run.
    RTL_ROOT=$tree BUILD_ROOT=build/gates/$tag \
      SIM_FLAGS="-MAKEFLAGS VM_PARALLEL_BUILDS=1 -Wno-TIMESCALEMOD -Wno-SPECIFYIGN ${SIM_FLAGS:-}" \
      scripts/run_test.sh "$target"
    ;;

  reset)
    # Icarus keeps four-valued state, so every flop and RAM word starts as X.
    out=$work/reset_$(basename "$target" .sv)
    rm -rf "$out"
    mkdir -p "$out"
    top=$(sed -n 's/^module[[:space:]]\+\([a-z0-9_]\+\).*/\1/p' "$target" | head -n 1)
    # shellcheck disable=SC2086
    iverilog -g2012 -o "$out/sim" -s "$top" -I rtl ${defines//+define+/-D} \
      $packages "$target" "${models[@]}" >"$out/build.log" 2>&1 ||
      fail "build error, see $out/build.log" 2
    (cd "$out" && timeout "${TEST_TIMEOUT:-7200}" vvp -n "$out/sim" ${PLUSARGS:-} \
      </dev/null >"$out/sim.log" 2>&1) || fail "simulation exit $?, see $out/sim.log"
    grep -q 'TEST FAILED\|ERROR' "$out/sim.log" && fail "errors in $out/sim.log"
    grep -q 'TEST PASSED' "$out/sim.log" || fail "no TEST PASSED in $out/sim.log"
    echo "PASS gates reset $target"
    ;;

  *)
    echo "$usage"
    exit 2
    ;;
esac
