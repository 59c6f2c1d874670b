#!/usr/bin/env bash
# usage: dv/mutants/equiv.sh BUILD_DIR [ID...]
# Environment: EQUIV_TIMEOUT (seconds per proof, default 3600), EQUIV_JOBS (default nproc),
# EQUIV_MEMORY_MB (virtual memory of each process, default 6000).
set -u -o pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)
export TMPDIR=/tmp

out=$(mkdir -p "${1:?build folder}" && cd "$1" && pwd) || exit 1
shift
table=dv/mutants/mutants.tsv
limit=${EQUIV_TIMEOUT:-3600}

if ! command -v eqy > /dev/null; then
  echo "CHECK mutants-equiv FAIL (eqy not installed)"
  exit 1
fi

ids=("$@")
if [ "${#ids[@]}" -eq 0 ]; then
  for proof in dv/mutants/eqy/M*.eqy; do
    ids+=("$(basename "$proof" .eqy)")
  done
fi

# Each proof runs in a folder of its own, with the tree as it is under gold/ and the tree with
# the row applied under gate/, which are the paths the .eqy files read.
fail=0
for id in "${ids[@]}"; do
  proof=dv/mutants/eqy/$id.eqy
  dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  if [ ! -f "$proof" ]; then
    echo "CHECK equiv-$id FAIL (no proof file $proof)"
    fail=1
    continue
  fi
  for side in gold gate; do
    mkdir -p "$dir/$side/dv"
    cp -a rtl syn "$dir/$side/"
    cp -a dv/mutants "$dir/$side/dv/"
  done
  applied=$(python3 dv/mutants/table.py apply "$table" "$id" "$dir/gate")
  if [[ "$applied" != LINE* ]]; then
    echo "CHECK equiv-$id FAIL (row not applied: $applied)"
    fail=1
    continue
  fi

  # a solver that runs away is stopped by its memory limit rather than by the machine
  start=$(date +%s)
  (
    cd "$dir" || exit 1
    ulimit -v $((${EQUIV_MEMORY_MB:-6000} * 1024))
    timeout "$limit" eqy -f "$root/$proof" -d work -j "${EQUIV_JOBS:-$(nproc)}"
  ) > "$dir/eqy.log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  proved=$(grep -c "Proved equivalence of partition" "$dir/eqy.log")
  if [ "$status" -eq 0 ] && grep -q "DONE (PASS" "$dir/eqy.log"; then
    echo "CHECK equiv-$id PASS ($proved partitions proved, ${seconds}s)"
  elif [ "$status" -eq 124 ]; then
    echo "CHECK equiv-$id FAIL (undecided after ${limit}s, log $dir/eqy.log)"
    fail=1
  else
    reason=$(grep -m1 -E "Could not prove|ERROR" "$dir/eqy.log" | cut -c1-200)
    echo "CHECK equiv-$id FAIL (${reason:-eqy exit status $status}, log $dir/eqy.log)"
    fail=1
  fi
done
exit $fail
