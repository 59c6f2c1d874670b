#!/usr/bin/env bash
# usage: dv/mutants/run.sh BUILD_DIR all|ci [ID...]
# Environment: MUTANT_JOBS (parallel mutants, default nproc), MUTANT_TEST_TIMEOUT (seconds per
# test run, default 900, the limit of the top-level run.sh), MUTANT_BUILD_TIMEOUT (seconds per
# build, default 3600), MUTANT_KEEP=1 keeps each copy's object files.
set -u -o pipefail
cd "$(dirname "$0")/../.."
self=$(pwd)/dv/mutants/run.sh

table=dv/mutants/mutants.tsv
units=dv/mutants/ci_units.txt

# one test in one copy, printing its TEST line; the rotate network has a testbench of its own
if [ "${1:-}" = --test ]; then
  dir=$2 test=$3 seed=$4
  if [ "$test" = shift ]; then
    line=$(timeout "$MUTANT_TEST_TIMEOUT" "$dir/dv/unit/shift/run.sh" "$dir/build/shift" "$seed" \
      | grep -m1 '^TEST shift')
    [ -n "$line" ] && echo "TEST ship/shift ${line#TEST shift } (seed $seed, unit testbench)"
  else
    # run.sh stops the simulator itself after 900 s and reports exit status 124
    timeout $((MUTANT_TEST_TIMEOUT + 60)) "$dir/dv/tb/run.sh" "$dir/build/tb" ship "$test" "$seed" \
      | grep '^TEST '
  fi
  exit 0
fi

# one mutant, called back through xargs
if [ "${1:-}" = --one ]; then
  out=$2
  IFS=$'\t' read -r id test seed waiver <<< "$3"
  read -r -a VERILATE <<< "$VERILATE_LINE"
  dir=$out/$id
  rm -rf "$dir"
  cp -a "$out/source" "$dir"
  mkdir -p "$dir/build/tb/ship"
  applied=$(python3 dv/mutants/table.py apply "$out/source/$table" "$id" "$dir")
  if [[ "$applied" != LINE* ]]; then
    echo "MUTANT $id GONE ($applied)"
    exit 0
  fi

  start=$(date +%s)
  if [ "$test" = shift ]; then
    status=0
  else
    (cd "$dir" && timeout "$MUTANT_BUILD_TIMEOUT" "${VERILATE[@]}") > "$dir/build.log" 2>&1
    status=$?
  fi
  build_seconds=$(($(date +%s) - start))
  if [ "$status" -eq 124 ]; then
    echo "MUTANT $id TIMEOUT (build over ${MUTANT_BUILD_TIMEOUT}s, log $dir/build.log)"
    exit 0
  elif [ "$status" -ne 0 ] || { [ "$test" != shift ] && [ ! -x "$dir/build/tb/ship/dj_tb" ]; }; then
    echo "MUTANT $id NOBUILD ($(grep -m1 -E '%Error' "$dir/build.log"), log $dir/build.log)"
    exit 0
  fi

  start=$(date +%s)
  line=$("$self" --test "$dir" "$test" "$seed")
  test_seconds=$(($(date +%s) - start))
  [ "${MUTANT_KEEP:-0}" = 1 ] || rm -rf "$dir/build/tb/ship/obj" "$dir/build/tb/ship/dj_tb" "$dir/build/shift/obj"
  times="$test, $applied, build ${build_seconds}s, test ${test_seconds}s"
  if [[ "$line" == *"(build, see"* ]]; then
    echo "MUTANT $id NOBUILD ($times, log $dir/build/shift/build.log)"
  elif [ -z "$line" ] || [[ "$line" == *"exit status 124"* ]]; then
    echo "MUTANT $id TIMEOUT ($times)"
  elif [[ "$line" == *" PASS "* ]]; then
    if [[ "$waiver" == equivalent* ]]; then
      echo "MUTANT $id EQUIVALENT ($times, $waiver)"
    elif [ "$waiver" != - ]; then
      echo "MUTANT $id WAIVED ($times, survives: $waiver)"
    else
      echo "MUTANT $id SURVIVED ($times)"
    fi
  else
    echo "MUTANT $id KILLED ($times: ${line#TEST ship/$test })"
  fi
  exit 0
fi

out=${1:?build folder}
scope=${2:?all or ci}
shift 2
mkdir -p "$out"
out=$(cd "$out" && pwd)
started=$(date +%s)

if [ "$scope" = ci ] && [ ! -f "$units" ]; then
  echo "MUTANT setup FAIL (no $units)"
  exit 1
fi
rows=$(python3 dv/mutants/table.py rows "$table" "$scope" "$units" "$@") || {
  echo "MUTANT setup FAIL (table unreadable)"
  exit 1
}
if [ -z "$rows" ]; then
  echo "mutants: none selected for $scope"
  exit 0
fi

# The testbench flags are taken from tb.mk. Warnings do not stop a mutant build, because a
# fault may well trip lint; one file per class keeps each recompile to the code that changed.
tb_vars=$(make -s --no-print-directory BUILD_DIR="$out/make" \
  --eval $'mutant-vars:\n\t@echo $(TB_VERILATOR) +define+$(CFG_ship)\n\t@echo $(RTL_FILES) $(TB_SOURCES) $(TB_DIR)/dj_model_bridge.c' \
  mutant-vars) || {
  echo "MUTANT setup FAIL (testbench flags unreadable from tb.mk)"
  exit 1
}
read -r -a verilator_flags <<< "$(sed -n 1p <<< "$tb_vars")"
read -r -a sources <<< "$(sed -n 2p <<< "$tb_vars")"
jobs=${MUTANT_JOBS:-$(nproc)}
build_jobs=$(( ($(nproc) + jobs - 1) / jobs + 1 ))
VERILATE=("${verilator_flags[@]}" -Wno-fatal --output-groups 0 --build-jobs "$build_jobs"
  -Mdir build/tb/ship/obj -o ../dj_tb "${sources[@]}")
export MUTANT_TEST_TIMEOUT=${MUTANT_TEST_TIMEOUT:-900}
export MUTANT_BUILD_TIMEOUT=${MUTANT_BUILD_TIMEOUT:-3600}

# compiler cache, seeded by the unmutated tree
export OBJCACHE=ccache
export CCACHE_DIR=$out/ccache
export CCACHE_BASEDIR=$out
export CCACHE_NOHASHDIR=1
export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-20G}
if ! command -v ccache > /dev/null; then
  echo "MUTANT setup FAIL (ccache not installed)"
  exit 1
fi

# one snapshot of the tree for every copy, so that edits during the run do not mix in
rm -rf "$out/source"
mkdir -p "$out/source"
cp -a rtl dv syn Makefile "$out/source/"

# unmutated tree: build, then every selected test must pass on it
base=$out/base
rm -rf "$base"
cp -a "$out/source" "$base"
mkdir -p "$base/build/tb/ship"
start=$(date +%s)
if ! (cd "$base" && timeout "$MUTANT_BUILD_TIMEOUT" "${VERILATE[@]}" --build-jobs "$(nproc)") \
  > "$base/build.log" 2>&1 \
  || [ ! -x "$base/build/tb/ship/dj_tb" ]; then
  echo "MUTANT base FAIL (unmutated tree does not build, log $base/build.log)"
  exit 1
fi
echo "mutants: unmutated build $(($(date +%s) - start))s"
cut -f3,4 <<< "$rows" | sort -u \
  | xargs -P "$jobs" -L 1 "$self" --test "$base" \
  > "$base/results.txt"
cat "$base/results.txt"

results=$out/results.txt
: > "$results"
while IFS=$'\t' read -r id unit test seed waiver; do
  if ! grep -qE "^TEST ship/$test PASS .*seed $seed[,)]" "$base/results.txt"; then
    echo "MUTANT $id FAIL (test $test seed $seed fails on the unmutated tree)" | tee -a "$results"
  else
    printf '%s\t%s\t%s\t%s\n' "$id" "$test" "$seed" "$waiver"
  fi
done <<< "$rows" > "$out/queue.txt"

export VERILATE_LINE="${VERILATE[*]}"
# survivors listed in known_survivors.txt still run and are reported, but as known issues
known_ids=$(grep -v '^#' dv/mutants/known_survivors.txt 2> /dev/null | cut -f1 | paste -sd'|')
xargs -P "$jobs" -n 1 -d '\n' "$self" --one "$out" < "$out/queue.txt" \
  | sed -E "s/^MUTANT (${known_ids:-none}) (SURVIVED|TIMEOUT)/MUTANT \1 KNOWN-\2/" \
  | tee -a "$results"

count() { grep -c "^MUTANT \S* $1" "$results"; }
killed=$(count KILLED)
survived=$(count SURVIVED)
timeouts=$(count TIMEOUT)
waived=$(count WAIVED)
equivalent=$(count EQUIVALENT)
nobuild=$(count NOBUILD)
gone=$(count GONE)
failed=$(count FAIL)
echo "mutants: $killed killed, $survived survived, $timeouts timed out, $equivalent equivalent, $waived waived," \
  "$nobuild not built, $gone gone, $failed not run (test fails unmutated)," \
  "$(wc -l <<< "$rows") selected, $(($(date +%s) - started))s"
[ $((survived + timeouts + failed)) -eq 0 ]
