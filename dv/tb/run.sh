#!/usr/bin/env bash
# usage: dv/tb/run.sh TB_BUILD_DIR BUILD TEST SEED
set -u -o pipefail
cd "$(dirname "$0")/../.."

root=${1:?testbench build folder}
build=${2:?build name}
test=${3:?test name}
seed=${4:-1}
binary="$root/$build/dj_tb"
log="$root/logs/$build-$test-$seed.log"
mkdir -p "$root/logs"

if [ ! -x "$binary" ]; then
  echo "TEST $build/$test FAIL no binary $binary"
  exit 1
fi

start=$(date +%s)
timeout 900 "$binary" +TEST="$test" +SEED="$seed" +PYTHON="${PYTHON:-python3}" \
  +FAIL_DUMP="$root/logs/$build-$test-$seed.job" \
  +verilator+seed+"$seed" +verilator+rand+reset+2 > "$log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))

line=$(grep -m1 -E "^TEST $test (PASS|FAIL|SKIP)" "$log")
grep -E '^METRIC' "$log" | sed "s|^|$build |"
if [ "$status" -eq 0 ] && [ "$line" = "TEST $test PASS" ]; then
  echo "TEST $build/$test PASS (seed $seed, ${seconds}s)"
  exit 0
fi
if [ "$status" -eq 0 ] && [ "${line#TEST $test SKIP}" != "$line" ]; then
  echo "TEST $build/$test SKIP${line#TEST $test SKIP} (seed $seed)"
  exit 0
fi
# a pass line from a run that then ends badly is no pass
if [ -z "$line" ] || [ "${line#TEST $test FAIL}" = "$line" ]; then
  line="TEST $test FAIL exit status $status: $(grep -m1 -E '%(Error|Fatal)|Assertion' "$log")"
fi
echo "${line/TEST $test/TEST $build/$test} (seed $seed, log $log)"
exit 1
