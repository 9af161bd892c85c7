#!/usr/bin/env bash
set -uo pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
cd "$ROOT"

results=${BUILD_ROOT:-build/test}/results
rm -rf "$results"
mkdir -p "$results"

if [[ $# -gt 0 ]]; then
  tests=("$@")
else
  # Release runs (dv/top/release) take hours and run only from make release.
  mapfile -t tests < <(grep -rl --include='*.f' -E '^[[:space:]]*--top-module' dv |
    grep -v '^dv/top/release/' | sort)
fi

# Known failures: "path/to/test.f  reason" per line
declare -A known
if [[ -f dv/known_failing.txt ]]; then
  while read -r path reason; do
    [[ -z $path || $path == \#* ]] && continue
    known[$path]=${reason:-listed}
  done <dv/known_failing.txt
fi

# One test per core; builds share the cores
export BUILD_JOBS=$(nproc)
printf '%s\n' "${tests[@]}" | xargs -r -P "$(nproc)" -I{} \
  bash -c 'scripts/run_test.sh "$1" >"$2/$(echo "$1" | tr / _).log" 2>&1' _ {} "$results"

passed=0
failed=0
known_failed=0
unexpected=0
for test in "${tests[@]}"; do
  log=$results/$(echo "$test" | tr / _).log
  if grep -q '^PASS ' "$log"; then
    passed=$((passed + 1))
    if [[ -n ${known[$test]:-} ]]; then
      echo "UNEXPECTED PASS $test is listed in dv/known_failing.txt: remove it from the list"
      unexpected=$((unexpected + 1))
    else
      echo "PASS $test"
    fi
  else
    if [[ -n ${known[$test]:-} ]]; then
      known_failed=$((known_failed + 1))
      echo "KNOWN $(tail -n 1 "$log") [${known[$test]}]"
    else
      failed=$((failed + 1))
      tail -n 1 "$log"
      unexpected=$((unexpected + 1))
    fi
  fi
done

# Known failures ran and failed as listed; the summary counts them as skipped.
if [[ $known_failed -gt 0 ]]; then
  echo "$known_failed known failures from dv/known_failing.txt, counted as skipped below"
  echo "$passed passed, $failed failed, $known_failed skipped"
else
  echo "$passed passed, $failed failed"
fi
[[ $unexpected -eq 0 ]]
