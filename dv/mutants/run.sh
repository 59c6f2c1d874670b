#!/usr/bin/env bash
# usage: dv/mutants/run.sh BUILD_DIR all|ci [ID...]
# Environment: MUTANT_JOBS (parallel test runs and copy builds, default nproc), MUTANT_BUILD_JOBS
# (compile jobs of the schema build, default nproc), MUTANT_TEST_TIMEOUT (seconds per test run,
# default 900, the limit of the top-level run.sh), MUTANT_BUILD_TIMEOUT (seconds per build,
# default 3600), MUTANT_KEEP=1 keeps the object files of copies of their own.
set -u -o pipefail
cd "$(dirname "$0")/../.."
self=$(pwd)/dv/mutants/run.sh

table=dv/mutants/mutants.tsv
units=dv/mutants/ci_units.txt

# one test, printing its TEST line (the rotate network has a testbench of its own)
if [ "${1:-}" = --test ]; then
  dir=$2 tb_root=$3 test=$4 seed=$5
  if [ "$test" = shift ]; then
    line=$(timeout "$MUTANT_TEST_TIMEOUT" "$dir/dv/unit/shift/run.sh" "$dir/build/shift" "$seed" \
      | grep -m1 '^TEST shift')
    [ -n "$line" ] && echo "TEST ship/shift ${line#TEST shift } (seed $seed, unit testbench)"
  else
    # run.sh stops the simulator itself after 900 s and reports exit status 124
    timeout $((MUTANT_TEST_TIMEOUT + 60)) "$dir/dv/tb/run.sh" "$tb_root" ship "$test" "$seed" \
      | grep '^TEST '
  fi
  exit 0
fi

# Verilator and the C++ compile run as two steps, so Verilator's memory is free before the
# compiler starts
if [ "${1:-}" = --build ]; then
  dir=$2 jobs=$3
  shift 3
  read -r -a flags <<< "$VERILATE_FLAGS"
  read -r -a sources <<< "$VERILATE_SOURCES"
  cd "$dir" || exit 1
  "${flags[@]}" "$@" "${sources[@]}" || exit 1
  exec make -s -C build/tb/ship/obj -f "$(basename "$(ls build/tb/ship/obj/V*.mk | grep -v _classes)")" -j "$jobs"
fi

# one mutant, called back through xargs
if [ "${1:-}" = --one ]; then
  out=$2
  IFS=$'\t' read -r id test seed waiver how <<< "$3"
  if [ "$how" = base ]; then
    exec "$self" --test "$out/schema" "$out/schema/build/tb" "$test" "$seed"
  fi
  start=$(date +%s)
  if [ "$how" = schema ]; then
    # the schema binary, with this row selected by its plusarg
    tb_root=$out/runs/$id
    rm -rf "$tb_root"
    mkdir -p "$tb_root/ship"
    printf '#!/bin/sh\nexec "%s" +MUTANT=%s "$@"\n' "$out/schema/build/tb/ship/dj_tb" "$id" \
      > "$tb_root/ship/dj_tb"
    chmod +x "$tb_root/ship/dj_tb"
    dir=$out/schema
    applied="schema"
    status=0
  else
    dir=$out/$id
    tb_root=$dir/build/tb
    rm -rf "$dir"
    cp -a "$out/source" "$dir"
    mkdir -p "$dir/build/tb/ship"
    applied=$(python3 dv/mutants/table.py apply "$out/source/$table" "$id" "$dir")
    if [[ "$applied" != LINE* ]]; then
      echo "MUTANT $id GONE ($applied)"
      exit 0
    fi
    applied="own copy, $applied"
    status=0
    if [ "$test" != shift ]; then
      timeout "$MUTANT_BUILD_TIMEOUT" "$self" --build "$dir" "$COPY_BUILD_JOBS" > "$dir/build.log" 2>&1
      status=$?
    fi
  fi
  build_seconds=$(($(date +%s) - start))
  if [ "$status" -eq 124 ]; then
    echo "MUTANT $id TIMEOUT (build over ${MUTANT_BUILD_TIMEOUT}s, log $dir/build.log)"
    exit 0
  elif [ "$status" -ne 0 ] || { [ "$test" != shift ] && [ ! -x "$tb_root/ship/dj_tb" ]; }; then
    echo "MUTANT $id NOBUILD ($(grep -m1 -E '%Error' "$dir/build.log"), log $dir/build.log)"
    exit 0
  fi

  start=$(date +%s)
  line=$("$self" --test "$dir" "$tb_root" "$test" "$seed")
  test_seconds=$(($(date +%s) - start))
  if [ "$how" != schema ] && [ "${MUTANT_KEEP:-0}" != 1 ]; then
    rm -rf "$dir/build/tb/ship/obj" "$dir/build/tb/ship/dj_tb" "$dir/build/shift/obj"
  fi
  times="$test, $applied, build ${build_seconds}s, test ${test_seconds}s"
  if [[ "$line" == *"(build, see"* ]]; then
    echo "MUTANT $id NOBUILD ($times, log $dir/build/shift/build.log)"
  elif [ -z "$line" ] || [[ "$line" == *"exit status 124"* ]]; then
    echo "MUTANT $id TIMEOUT ($times)"
  elif [[ "$line" == *" PASS "* ]]; then
    if [ "$waiver" != - ]; then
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

# one snapshot of the tree for every copy, so that edits during the run do not mix in
rm -rf "$out/source" "$out/runs"
mkdir -p "$out/source"
cp -a rtl dv syn Makefile "$out/source/"

# The testbench flags and file lists are taken from the snapshot's tb.mk. Warnings do not stop a
# mutant build, because a fault may well trip lint.
tb_vars=$(make -s --no-print-directory -C "$out/source" BUILD_DIR="$out/make" \
  --eval $'mutant-vars:\n\t@echo $(TB_VERILATOR) +define+$(CFG_ship)\n\t@echo $(RTL_FILES) $(TB_SOURCES) $(TB_DIR)/dj_model_bridge.c\n\t@echo $(TB_KNOWN_FAILING)' \
  mutant-vars) || {
  echo "MUTANT setup FAIL (testbench flags unreadable from tb.mk)"
  exit 1
}
VERILATE_FLAGS="$(sed -n 1p <<< "$tb_vars" | sed 's/--binary/--cc --exe --main --timing/')"
VERILATE_FLAGS+=" -Wno-fatal -Mdir build/tb/ship/obj -o ../dj_tb"
export VERILATE_FLAGS
export VERILATE_SOURCES="$(sed -n 2p <<< "$tb_vars")"
known_failing=" $(sed -n 3p <<< "$tb_vars") "
jobs=${MUTANT_JOBS:-$(nproc)}
export COPY_BUILD_JOBS=$(( ($(nproc) + jobs - 1) / jobs + 1 ))
export MUTANT_TEST_TIMEOUT=${MUTANT_TEST_TIMEOUT:-900}
export MUTANT_BUILD_TIMEOUT=${MUTANT_BUILD_TIMEOUT:-3600}

# compiler cache, shared by the schema build and the copies
if ! command -v ccache > /dev/null; then
  echo "MUTANT setup FAIL (ccache not installed)"
  exit 1
fi
export OBJCACHE=ccache
export CCACHE_DIR=$out/ccache
export CCACHE_BASEDIR=$out
export CCACHE_NOHASHDIR=1
export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-20G}

# Every row that can be switched at run time goes into one schema copy behind +MUTANT. A row
# whose schema line breaks the build is moved to a copy of its own and the schema rebuilt.
schema=$out/schema
plan=$out/plan.txt
demoted=()
for attempt in 1 2 3; do
  rm -rf "$schema"
  cp -a "$out/source" "$schema"
  mkdir -p "$schema/build/tb/ship"
  selected=()
  while IFS=$'\t' read -r id unit test seed waiver; do
    [ "$test" = shift ] && continue
    [[ " ${demoted[*]} " == *" $id "* ]] && continue
    selected+=("$id")
  done <<< "$rows"
  python3 dv/mutants/table.py schema "$out/source/$table" "$schema" "${selected[@]}" > "$plan" || {
    echo "MUTANT setup FAIL (schema copy not made)"
    exit 1
  }

  start=$(date +%s)
  if timeout "$MUTANT_BUILD_TIMEOUT" "$self" --build "$schema" "${MUTANT_BUILD_JOBS:-$(nproc)}" \
    dv/mutants/dj_mutant_pkg.sv > "$schema/build.log" 2>&1 && [ -x "$schema/build/tb/ship/dj_tb" ]; then
    echo "mutants: schema build $(($(date +%s) - start))s"
    break
  fi
  broken=()
  while read -r id; do
    broken+=("$id")
  done < <(grep -oE '^%Error[^:]*: rtl/[^:]+:[0-9]+' "$schema/build.log" \
    | sed -E 's/^%Error[^:]*: //' | sort -u \
    | while IFS=: read -r file number; do
        awk -F'\t' -v file="$file" -v number="$number" '$4 == file {print $1}' "$out/source/$table" \
          | while read -r id; do
              grep -q "^$id SCHEMA $number\$" "$plan" && echo "$id"
            done
      done)
  if [ "${#broken[@]}" -eq 0 ] || [ "$attempt" -eq 3 ]; then
    echo "MUTANT base FAIL (schema copy does not build, log $schema/build.log)"
    exit 1
  fi
  echo "mutants: ${broken[*]} break the schema build, each moves to a copy of its own"
  demoted+=("${broken[@]}")
done

# The unmutated runs share one pool with the mutants, so that no stage waits for the slowest
# test of another. A row counts only when its test passes unmutated.
queue=$out/queue.txt
raw=$out/raw.txt
cut -f3,4 <<< "$rows" | sort -u | awk -F'\t' '{ printf "-\t%s\t%s\t-\tbase\n", $1, $2 }' > "$queue"
while IFS=$'\t' read -r id unit test seed waiver; do
  how=copy
  grep -q "^$id SCHEMA " "$plan" && how=schema
  grep -q "^$id GONE " "$plan" && continue
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$test" "$seed" "$waiver" "$how" >> "$queue"
done <<< "$rows"
grep -E "^[^ ]+ COPY " "$plan" | sed 's/^/mutants: /; s/ COPY / own copy, /'
xargs -P "$jobs" -n 1 -d '\n' "$self" --one "$out" < "$queue" > "$raw"

# the schema binary with nothing selected is the unmutated design
grep '^TEST ' "$raw" | sort
results=$out/results.txt
: > "$results"
declare -A known=()
if [ -f dv/mutants/known_survivors.txt ]; then
  while IFS=$'\t' read -r id reason; do
    [[ -z "$id" || "$id" == \#* ]] && continue
    known[$id]=${reason:-no reason given}
  done < dv/mutants/known_survivors.txt
fi
unjudged='^MUTANT [^ ]+ (SURVIVED|TIMEOUT) \((.*)\)$'
while IFS=$'\t' read -r id unit test seed waiver; do
  if grep -q "^$id GONE " "$plan"; then
    echo "MUTANT $id GONE ($(grep -m1 "^$id GONE " "$plan" | cut -d' ' -f3-))"
  elif ! grep -qE "^TEST ship/$test PASS .*seed $seed[,)]" "$raw"; then
    # a test in the testbench's known-failing list is reported there, so the row waits for it
    if [[ "$known_failing" == *" ship/$test "* ]]; then
      echo "MUTANT $id KNOWN-FAIL (test $test seed $seed is known failing on the unmutated design)"
    else
      echo "MUTANT $id FAIL (test $test seed $seed fails on the unmutated design)"
    fi
  else
    line=$(grep -m1 "^MUTANT $id " "$raw")
    [ -n "$line" ] || line="MUTANT $id FAIL (no result)"
    # A listed survivor is a known issue. Its verdict is neither KILLED nor SURVIVED, so CI
    # counts it neither as a kill nor as a failure.
    if [ -n "${known[$id]+listed}" ] && [[ "$line" =~ $unjudged ]]; then
      line="MUTANT $id KNOWN-${BASH_REMATCH[1]} (${BASH_REMATCH[2]}, known survivor: ${known[$id]})"
    fi
    echo "$line"
  fi
done <<< "$rows" | tee "$results"

count() { awk -v verdict="$1" '$1 == "MUTANT" && $3 == verdict { n++ } END { print n + 0 }' "$results"; }
killed=$(count KILLED)
survived=$(count SURVIVED)
known_survived=$(count KNOWN-SURVIVED)
timeouts=$(count TIMEOUT)
known_timeouts=$(count KNOWN-TIMEOUT)
waived=$(count WAIVED)
nobuild=$(count NOBUILD)
gone=$(count GONE)
failed=$(count FAIL)
known_failing_rows=$(count KNOWN-FAIL)

overwaived=0
if [ "$waived" -gt 2 ]; then
  echo "MUTANT waivers FAIL ($waived rows waived, two at most)"
  overwaived=1
fi
echo "mutants: $killed killed, $survived survived, $known_survived known survived," \
  "$timeouts timed out, $known_timeouts known timed out, $waived waived," \
  "$nobuild not built, $gone gone, $failed not run (test fails unmutated)," \
  "$known_failing_rows waiting for a known-failing test," \
  "$(wc -l <<< "$rows") selected, $(($(date +%s) - started))s"
[ $((survived + timeouts + failed + overwaived)) -eq 0 ]
