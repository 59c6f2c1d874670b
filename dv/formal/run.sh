#!/usr/bin/env bash
# usage: dv/formal/run.sh BUILD_DIR [PROOF...]
# Environment: FORMAL_JOBS (parallel sby runs, default 4), FORMAL_TIMEOUT (seconds per run,
# default 1200), FORMAL_MEMORY_MB (virtual memory of each run, default 4000), FORMAL_RTL (read
# the RTL from this folder instead, for a planted fault on a copy).
set -u -o pipefail
export TMPDIR=/tmp

out=$(mkdir -p "${1:?build folder}" && cd "$1" && pwd) || exit 1
rtl=""
if [ -n "${FORMAL_RTL:-}" ]; then
  rtl=$(cd "$FORMAL_RTL" && pwd) || exit 1
fi
shift
cd "$(dirname "$0")" || exit 1
here=$(pwd)

# proof name, sby file, proof task, cover task, in start order
# the dj_out proof is the longest, so it starts first to keep it from ending the run late
table=(
  "out dj_out.sby proof cover"
  "fifo3 dj_fifo.sby prove3 cover3"
  "fifo4 dj_fifo.sby prove4 cover4"
  "jobq dj_jobq.sby proof cover"
  "sched dj_sched.sby proof cover"
  "llrin dj_llrin.sby proof cover"
  "tabwait dj_tabwait.sby proof cover"
  "tabwait1 dj_tabwait.sby proof1 cover1"
)

selected=()
for row in "${table[@]}"; do
  read -r name _ <<< "$row"
  if [ $# -eq 0 ] || [[ " $* " == *" $name "* ]]; then
    selected+=("$row")
  fi
done

if ! command -v sby > /dev/null || ! command -v yosys > /dev/null; then
  for row in "${selected[@]}"; do
    read -r name _ <<< "$row"
    echo "CHECK formal-$name FAIL (sby or yosys not installed)"
  done
  exit 1
fi

run_task() {
  local name=$1 file=$2 task=$3
  local dir=$out/$name-$task start status

  # another RTL folder needs a copy of the sby file with absolute paths
  if [ -n "$rtl" ]; then
    sed -e "s|^rtl .*|rtl $rtl|" -e "s| \.\./| $here/../|" "$file" > "$dir.sby"
    file=$dir.sby
  fi

  start=$(date +%s)
  (
    ulimit -v $((${FORMAL_MEMORY_MB:-4000} * 1024))
    timeout "${FORMAL_TIMEOUT:-1200}" sby -f "$file" -d "$dir" "$task"
  ) > "$dir.log" 2>&1
  status=$?
  echo "$status $(($(date +%s) - start))" > "$dir.status"
}
export -f run_task
export out rtl here

for row in "${selected[@]}"; do
  read -r name file proof cover <<< "$row"
  rm -rf "$out/$name-$proof" "$out/$name-$cover" "$out/$name-$proof.status" "$out/$name-$cover.status"
  printf '%s %s %s\n' "$name" "$file" "$proof" "$name" "$file" "$cover"
done | xargs -P "${FORMAL_JOBS:-4}" -L 1 bash -c 'run_task "$@"' _

# a run passes only when sby reports PASS, so an undecided proof or an unreached cover fails
verdict() {
  local name=$1 task=$2 status seconds reason
  if [ ! -f "$out/$name-$task.status" ]; then
    echo "$task did not run"
    return 1
  fi
  read -r status seconds < "$out/$name-$task.status"
  if [ "$status" -eq 0 ] && grep -q "DONE (PASS" "$out/$name-$task.log"; then
    echo "$task ${seconds}s"
    return 0
  fi
  if [ "$status" -eq 124 ]; then
    reason="undecided after ${seconds}s"
  else
    reason=$(grep -m1 -E "failed assertion|unreached cover|ERROR|DONE \(" "$out/$name-$task.log" \
      | sed 's/^SBY *[0-9:]* \[[^]]*\] //' | cut -c1-160)
  fi
  echo "$task ${reason:-exit status $status}, log $out/$name-$task.log"
  return 1
}

fail=0
for row in "${selected[@]}"; do
  read -r name file proof cover <<< "$row"
  proof_result=$(verdict "$name" "$proof")
  proof_status=$?
  cover_result=$(verdict "$name" "$cover")
  cover_status=$?
  if [ $proof_status -eq 0 ] && [ $cover_status -eq 0 ]; then
    echo "CHECK formal-$name PASS ($proof_result, $cover_result)"
  else
    echo "CHECK formal-$name FAIL ($proof_result; $cover_result)"
    fail=1
  fi
done
exit $fail
