#!/usr/bin/env bash
set -uo pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
cd "$ROOT"

usage="usage: gates.sh sim|pair|reset <netlist> <test.f or testbench.sv> [build]"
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
  sim | pair)
    # A build list of the netlist in a tree of its own, which run_test.sh
    # takes instead of rtl/. The test's own build must name the same list.
    tree=$work/rtl
    [[ $mode == pair ]] && tree=$work/pair/rtl
    [[ ${GATES_CELLS:-} == platform ]] && tree=${tree%/rtl}/platform/rtl
    rm -rf "$tree"
    mkdir -p "$tree"
    ln -s "$ROOT"/rtl/*.svh "$tree"/

    # Verilator writes the state of the platform's flop UDPs with blocking
    # assignments at the clock edge, so RTL that samples a netlist output
    # could see the new value in the edge that sets it. Verilator runs take
    # our copy of the sequential cells instead, whose flops update with
    # nonblocking writes like RTL flops.
    # GATES_CELLS=platform keeps the platform's models, to show the race.
    if [[ ${GATES_CELLS:-} != platform ]]; then
      dv/gates/gen_seq_cells.py --check --cells "$cells" ||
        fail "sequential cell models out of date" 2
      models=("$netlist")
      for file in "$cells"/*RVT*.v; do
        [[ $file == *_SEQ_* ]] || models+=("$file")
      done
      models+=("$ROOT/dv/gates/asap7_seq_cells.v" "$cells/empty.v" "$ROOT"/dv/unit/common/asap7/*.sv)
    fi

    # Pair mode keeps the unit's RTL in charge of the block and runs the
    # netlist beside it on the same inputs, to find the first output where
    # the two differ.
    if [[ $mode == pair ]]; then
      [[ -f rtl/$module.sv ]] || fail "no RTL file rtl/$module.sv" 2
      dv/gates/pair_wrapper.py "$netlist" "rtl/$module.sv" "$tree/pair" ||
        fail "cannot wrap $module" 2
      models[0]=$tree/pair/$module.sv
      models+=("$tree/pair/${module}_rtl.sv" "$tree/pair/${module}_gates.v")
    fi

    # A unit netlist runs inside the RTL of the rest of the block.
    {
      grep -v -e '^+incdir+' -e "^rtl/$module\.sv\$" <<<"$items" | sed "s#^rtl/#$ROOT/rtl/#"
      echo "+incdir+rtl"
      printf '%s\n' "${models[@]}"
    } >"$tree/sgr_$build.f"

    # The model is compiled in several parts instead of one file, so that the
    # code of a large netlist does not go through one compiler run. The pair
    # wrapper stops on a parameter that the netlist was not synthesized with,
    # and -Wno-fatal would let that $fatal pass as a warning.
    root=build/gates/$tag
    [[ $mode == pair ]] && root=$root/pair
    [[ ${GATES_CELLS:-} == platform ]] && root=$root/platform
    RTL_ROOT=$tree BUILD_ROOT=$root \
      SIM_FLAGS="-MAKEFLAGS VM_PARALLEL_BUILDS=1 -Wno-TIMESCALEMOD -Wno-SPECIFYIGN -Werror-USERFATAL ${SIM_FLAGS:-}" \
      scripts/run_test.sh "$target"
    status=$?
    if [[ $mode == pair && $status -eq 0 ]]; then
      log=$root/$(basename "$target" .f)/sim.log
      grep -q 'GATES PAIR 0 mismatches' "$log" || fail "netlist differs from RTL, see $log"
      echo "PASS gates pair $target, no output of $module differs"
    fi
    exit "$status"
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
