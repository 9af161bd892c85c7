#!/usr/bin/env bash
set -euo pipefail

cd "$(dirname "$0")/.."

build=${1:-default}
macros=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}/platforms/asap7/lib/NLDM
out=build/elab/$build
mkdir -p "$out"

# The RAM macros are read as black boxes from their Liberty views.
export TMPDIR=/tmp
yosys -q -l "$out/yosys.log" -p "
  read_liberty -lib $macros/fakeram*.lib $macros/fakeregfile*.lib
  read_slang -D SYNTHESIS -f rtl/sgr_$build.f --top sgr_top
  hierarchy -check -top sgr_top
  proc
  opt_clean
  tee -o $out/latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  check -assert
"
echo "elab $build: no latch, loop, undriven or multiply driven net"
