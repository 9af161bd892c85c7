#!/usr/bin/env bash
set -uo pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
cd "$ROOT"

test_file=${1:?usage: run_test.sh <test.f>}
name=$(basename "$test_file" .f)
rtl_root=${RTL_ROOT:-rtl}
BUILD=$ROOT/${BUILD_ROOT:-build/test}/$name
export ROOT BUILD

# Status 1 is a failed test and 2 a build error, which the mutant runner does
# not count as a kill.
fail() {
  echo "FAIL $test_file ($1)"
  exit "${2:-1}"
}

# Values of one "// key:" line kind, joined
directive() {
  sed -n "s#^[[:space:]]*//[[:space:]]*$1:[[:space:]]*##p" "$test_file"
}

[[ -f $test_file ]] || fail "no such file"
rm -rf "$BUILD"
mkdir -p "$BUILD"

# BUILD LIST
# Nested lists are inlined and every rtl/ path is moved to RTL_ROOT, so that
# a copied tree can stand in for rtl/.
build=$(directive build | head -n 1)
build_list=$rtl_root/sgr_${build:-default}.f

flatten() {
  local line
  while read -r line || [[ -n $line ]]; do
    line=${line//+incdir+rtl/+incdir+$rtl_root}
    line=$(sed -E "s#(^|[[:space:]])rtl/#\\1$rtl_root/#g" <<<"$line")
    if [[ $line =~ ^-f[[:space:]]+(.*)$ ]]; then
      flatten <"${BASH_REMATCH[1]}"
    else
      echo "$line"
    fi
  done
}

[[ -f $build_list ]] || fail "no build list $build_list" 2
sources=$(flatten <"$build_list")

# COMPILER CACHE
# Where ccache is installed, model builds go through it. The Verilator runtime
# is then compiled once per run instead of once per model. Depend mode takes
# the included files from the compiler's -MMD output, which saves the extra
# preprocessor pass on a miss.
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=${CCACHE_DIR:-$ROOT/build/ccache} CCACHE_BASEDIR=$ROOT
  export CCACHE_NOHASHDIR=1 CCACHE_DEPEND=1
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

# COMPILE
# Unit models whose tests simulate for a second or two are compiled at -O0, because their build is
# most of their cost and of each mutant's. The control testbench, one large timed process, took
# 75 s of CPU at -O1 and 18 s at -O0. Ingress tests simulate ten times slower at -O0 but as fast
# at -Og, which halves their builds. CFAR tests simulate twice as slow at -Og, so CFAR stays at
# -O1 with the other units. SIM_OPT overrides the choice.
case $test_file in
  dv/unit/ctrl/* | dv/unit/cube_writer/* | dv/unit/mem_port/* | dv/unit/angle/* | \
    dv/unit/repair/* | dv/unit/doppler/*) opt=-O0 ;;
  dv/unit/ingress/*) opt=-Og ;;
  *) opt=-O1 ;;
esac
# The rx4 and rx8 top-level models run one short test each, so their build counts for more than
# their simulation. At -Og the rx4 model built in half the time and simulated 21% slower.
if [[ $test_file == dv/top/* && ($build == rx4 || $build == rx8) ]]; then
  opt=-Og
fi
opt=${SIM_OPT:-$opt}

# Tests with the same sources, build list and RTL tree share one model. The
# lock keeps two of them from building it at the same time.
# A model is built again only when a source file or the tool has changed.
body=$(grep -v '^[[:space:]]*//' "$test_file")
key=$( (echo "$sources"; echo "$body") | sha1sum | cut -c1-12)
obj=$ROOT/${BUILD_ROOT:-build/test}/obj/$key
stamp=$(
  echo "$sources"
  echo "$body"
  # Testbench include files are not named in the list, so every one beside a listed file counts.
  # shellcheck disable=SC2086
  for file in $sources $body "$rtl_root"/*.svh dv/top/*.svh \
    $(for listed in $body; do [[ -f $listed ]] && echo "$(dirname "$listed")"/*.svh; done); do
    [[ -f $file ]] && cat "$file"
  done
  verilator --version
  echo "$opt"
) || fail "cannot read the sources" 2
stamp=$(sha1sum <<<"$stamp" | cut -c1-40)
mkdir -p "$obj"
(
  flock 9
  if [[ -x $obj/sim && $(cat "$obj/stamp" 2>/dev/null) == "$stamp" ]]; then
    echo "model $key is up to date"
    exit 0
  fi
  rm -f "$obj/stamp"
  echo "$sources" >"$obj/rtl.f"
  # Other models are compiled at -O1 rather than the default -Os. That halves the compile time of
  # the top-level model, which took more CPU than most of its tests, and e2e_small runs as fast.
  # At -O2 the top-level model took 2.4 times as long to build and simulated only 12% faster.
  # Every model is compiled as one file (VM_PARALLEL_BUILDS=0). The headers are then read once
  # and no precompiled header is built, which saves a third of a unit model's build, while
  # the slow code of the top-level model costs about 10 s more at -O1.
  # SIM_FLAGS adds compile options and files, such as the coverage build's.
  # shellcheck disable=SC2086
  verilator --binary --timing --assert -Wno-fatal \
    --x-initial unique --x-assign unique \
    -MAKEFLAGS "OPT_FAST=$opt VM_PARALLEL_BUILDS=0" \
    -j "${BUILD_JOBS:-$(nproc)}" \
    -I"$rtl_root" -f "$obj/rtl.f" -f "$test_file" \
    --Mdir "$obj" -o sim ${SIM_FLAGS:-} &&
    echo "$stamp" >"$obj/stamp"
) 9>"$obj.lock" >"$BUILD/build.log" 2>&1 || fail "build error, see $BUILD/build.log" 2

# RUN
while read -r command; do
  [[ -n $command ]] || continue
  bash -c "$command" >>"$BUILD/pre.log" 2>&1 || fail "pre command failed: $command"
done < <(directive pre)

plusargs=$(directive plusargs | tr '\n' ' ')
plusargs=${plusargs//\$BUILD/$BUILD}
plusargs=${plusargs//\$ROOT/$ROOT}

# The simulation runs in the test's build folder, so files that it writes stay
# out of the work tree.
# shellcheck disable=SC2086
run_sim() {
  cd "$BUILD" && exec $line_buffer timeout "${TEST_TIMEOUT:-1800}" "$obj/sim" +verilator+rand+reset+2 \
    $plusargs </dev/null >"$BUILD/sim.log" 2>&1
}

# STOP_ON_ERROR=1 ends the simulation at the first line that already fails the test, for runs
# that need only the verdict. The testbenches print ERROR or mismatch lines only when they
# count an error, and such a count always ends in TEST FAILED.
stop_at='^(ERROR[ :]|mismatch )|TEST FAILED|%Error'
line_buffer=
if [[ ${STOP_ON_ERROR:-0} == 1 ]]; then
  line_buffer="stdbuf -oL"
  rm -f "$BUILD/stopped"
  : >"$BUILD/sim.log"
  run_sim &
  sim=$!
  (grep -q -m 1 -E "$stop_at" < <(tail -n +1 -f --pid="$sim" "$BUILD/sim.log") &&
    touch "$BUILD/stopped" && kill "$sim") 2>/dev/null &
  watcher=$!
  wait "$sim"
  status=$?
  wait "$watcher"
  [[ -f $BUILD/stopped ]] && fail "stopped at the first error, see $BUILD/sim.log"
else
  (run_sim)
  status=$?
fi

[[ $status -eq 0 ]] || fail "simulation exit $status, see $BUILD/sim.log"
grep -q '%Error' "$BUILD/sim.log" && fail "%Error in $BUILD/sim.log"
grep -q 'TEST FAILED' "$BUILD/sim.log" && fail "TEST FAILED in $BUILD/sim.log"
grep -q 'TEST PASSED' "$BUILD/sim.log" || fail "no TEST PASSED in $BUILD/sim.log"

while read -r command; do
  [[ -n $command ]] || continue
  bash -c "$command" >>"$BUILD/post.log" 2>&1 || fail "post command failed: $command"
done < <(directive post)

echo "PASS $test_file"
