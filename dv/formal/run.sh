#!/usr/bin/env bash
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
out="$root/build/formal"
cd "$root" || exit 1

# TOOLS
for tool in sby eqy yosys yosys-abc yices-smt2 bitwuzla; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "formal: $tool not found"
    exit 1
  fi
done

# PROOFS
# Each line gives the sby or eqy file, its task and the depth the result covers.
# The proofs start longest first, so that the two cores of CI finish together.
# The Doppler engine proof goes ahead of the angle gather's eqy run, which
# takes a little longer, because its one solver call is the step that can run
# into its time limit on a busy machine.
proofs=(
  "doppler prove unbounded(k=1)"
  "angle_gather_mutant eqy equivalent"
  "cube_stage_mutant eqy equivalent"
  "fft_lane_scale prove unbounded(pdr)"
  "mem_port order 16"
  "det_list prove unbounded(k=4)"
  "cube_writer address unbounded(k=4)"
  "mem_port writes 39"
  "mem_port tags 22"
  "mem_port tag_limit reached(39)"
  "cube_writer cover 40"
  "det_list_mutant eqy equivalent"
  "fft_stage_mutant eqy equivalent"
  "mem_port cover 20"
  "repair_taper control unbounded(k=1)"
  "det_list cover 20"
  "repair_taper data unbounded(k=1)"
  "cfar_lanes_mutant eqy equivalent"
  "cube_writer once unbounded(k=3)"
  "secded_dec_mutant eqy equivalent"
  "cmul_mutant eqy equivalent"
  "doppler cover 24"
  "ram_1p_mutant eqy equivalent"
  "ctrl_seq cover 16"
  "ctrl_seq prove unbounded(pdr)"
  "doppler_fill prove unbounded(k=2)"
  "doppler_fill cover 16"
  "fft_lane_scale cover 40"
)

mkdir -p "$out"

# MUTANT COPIES
# A miter or an eqy run that proves a surviving mutant equivalent reads a
# renamed copy of its module with the mutant planted.
for row in 33 44 48 54 65 79 84 105 108; do
  if ! python3 dv/formal/plant_mutant.py "$row" "$out/mutants"; then
    echo "formal: cannot plant mutant $row"
    exit 1
  fi
done

start=$SECONDS

prove() {
  local name=$1 task=$2
  local work="$out/${name}_$task"
  local began=$SECONDS
  if [ "$task" = eqy ]; then
    TMPDIR=/tmp eqy -j 1 -f -d "$work" "dv/formal/$name.eqy" >"$work.log" 2>&1 &&
      echo PASS >"$work/status"
  else
    sby -f -d "$work" "dv/formal/$name.sby" "$task" >"$work.log" 2>&1
  fi
  echo $((SECONDS - began)) >"$work.seconds"
}

running=0
for entry in "${proofs[@]}"; do
  read -r name task depth <<<"$entry"
  if [ "$running" -ge "${FORMAL_JOBS:-$(nproc)}" ]; then
    wait -n
    running=$((running - 1))
  fi
  running=$((running + 1))
  prove "$name" "$task" &
done
wait

# REPORT
failed=0
for entry in "${proofs[@]}"; do
  read -r name task depth <<<"$entry"
  work="$out/${name}_$task"
  status=$(awk '{print $1}' "$work/status" 2>/dev/null)
  status=${status:-ERROR}
  printf '%-10s %-6s %-8s depth %-15s %4ds\n' "$name" "$task" "$status" "$depth" "$(cat "$work.seconds")"
  if [ "$status" != "PASS" ]; then
    failed=1
  fi
done

echo "formal: $((SECONDS - start))s in all"
exit $failed
