#!/usr/bin/env bash
# usage: dv/unit/shift/run.sh BUILD_DIR [SEED]
set -u -o pipefail

build=$(mkdir -p "${1:?build folder}" && cd "$1" && pwd) || exit 1
cd "$(dirname "$0")/../../.."
seed=${2:-1}

sources=(
  rtl/dj_pkg.sv
  rtl/dj_clkgate.sv
  rtl/dj_shift.sv
  dv/unit/dj_unit_verdict.sv
  dv/unit/shift/dj_shift_check.sv
  dv/unit/shift/tb_dj_shift.sv
)

if ! verilator --binary --timing --assert -Wall --build-jobs 0 \
  --top-module tb_dj_shift -Mdir "$build/obj" -o tb_dj_shift \
  "${sources[@]}" > "$build/build.log" 2>&1; then
  echo "TEST shift FAIL (build, see $build/build.log)"
  tail -20 "$build/build.log"
  exit 1
fi

"$build/obj/tb_dj_shift" +verilator+seed+"$seed" +verilator+rand+reset+2 > "$build/run.log" 2>&1
status=$?
grep -v '^- ' "$build/run.log" | grep -E '^(TEST|lanes)' || true
if [ "$status" -ne 0 ] || ! grep -q '^TEST shift PASS' "$build/run.log"; then
  grep -q '^TEST shift' "$build/run.log" || echo "TEST shift FAIL (exit $status, no result line)"
  tail -20 "$build/run.log"
  exit 1
fi
