#!/usr/bin/env bash
# Run the formal proofs: `bash dv/formal/run.sh` for all, `bash dv/formal/run.sh NAME` for one.
# Prints PASS/FAIL per proof and a count line; a failed, undecided or timed-out proof fails.
set -u

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)"
cd "$root" || exit 1

# name, .sby file, task (empty for none)
proofs=(
  "queue_flop4 dv/formal/queue.sby flop4"
  "queue_flop5 dv/formal/queue.sby flop5"
  "queue_ram4 dv/formal/queue.sby ram4"
  "queue_ram5 dv/formal/queue.sby ram5"
  "ring_ptr dv/formal/ring_ptr.sby"
  "sched_queue4 dv/formal/sched_queue.sby d4"
  "sched_queue5 dv/formal/sched_queue.sby d5"
  "ring dv/formal/ring.sby"
)
limit="${FORMAL_TIMEOUT:-1200}"
out="build/formal/proofs"

# abc needs a short TMPDIR
export TMPDIR=/tmp

passed=0
failed=0
ran=0
for line in "${proofs[@]}"; do
  read -r name file task <<<"$line"
  if [ $# -gt 0 ] && [ "$1" != "$name" ]; then
    continue
  fi
  ran=$((ran + 1))
  for tool in sby yosys yosys-abc yices-smt2 bitwuzla; do
    if ! command -v "$tool" >/dev/null; then
      echo "FAIL $name: $tool not found"
      failed=$((failed + 1))
      continue 2
    fi
  done
  mkdir -p "$out"
  rm -rf "${out:?}/$name"
  # the .sby files name their sources relative to their own folder
  (cd "$(dirname "$file")" &&
    timeout "$limit" sby -f -d "$root/$out/$name" "$(basename "$file")" ${task:+"$task"}) \
    >"$out/$name.log" 2>&1
  rc=$?
  status="$(grep -o 'DONE ([A-Z]*, rc=[0-9]*)' "$out/$name.log" | tail -1)"
  if [ $rc -eq 0 ] && [ "$status" = "DONE (PASS, rc=0)" ]; then
    echo "PASS $name"
    passed=$((passed + 1))
  else
    [ $rc -eq 124 ] && status="time-out after $limit s"
    echo "FAIL $name: ${status:-sby exit $rc} (log $out/$name.log)"
    grep -E 'failed assertion|Assert failed|induction failed' "$out/$name.log" | head -5
    failed=$((failed + 1))
  fi
done

if [ $ran -eq 0 ]; then
  echo "FAIL ${1:-formal}: no such proof"
  failed=1
fi
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
