#!/usr/bin/env bash
# usage: dv/unit/ram/run.sh BUILD_DIR [SEED]
set -u -o pipefail

build=$(mkdir -p "${1:?build folder}" && cd "$1" && pwd) || exit 1
cd "$(dirname "$0")/../../.."
seed=${2:-1}
status=0

# wrapper shapes of the shipped build, from an elaboration with the report module bound in
slang --disable-instance-caching --top dj_build_top -DDJ_BUILD_CFG=DJ_CFG_SHIP \
  $(cat rtl/dj_ldpc.f) dv/lint/dj_build_top.sv dv/unit/ram/dj_ram_report.sv \
  > "$build/shipped.log" 2>&1 &
slang_pid=$!

# kit models, linked from the installed PDK
source dv/unit/ram/sram_models.sh
find_sram_models
kit_ok=1
if [ -z "${PDK_ROOT:-}" ]; then
  echo "CHECK ram-kit FAIL (PDK_ROOT is not set)"
  kit_ok=0
elif [ "${#sram_missing[@]}" -gt 0 ]; then
  echo "CHECK ram-kit FAIL (missing in $sram_dir: ${sram_missing[*]})"
  kit_ok=0
fi

# FUNCTIONAL takes the models' zero-delay view. Without it their inputs pass through the
# delayed nets of timing checks that Verilator leaves undriven.
sources=(
  dv/unit/ram/dj_ram_macros.vlt
  "${sram_files[@]}"
  rtl/dj_ram_1r1w.sv
  rtl/dj_ram_1rw.sv
  dv/unit/dj_unit_verdict.sv
  dv/unit/ram/dj_ram_1r1w_check.sv
  dv/unit/ram/dj_ram_1rw_check.sv
  dv/unit/ram/tb_dj_ram.sv
)
# The run takes well under a second, so the model is compiled without optimization, which
# saves about a third of the build.
built=0
if [ "$kit_ok" -eq 1 ]; then
  if verilator --binary --timing --assert -Wall --build-jobs 0 \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    +define+DJ_RAM_MACRO_SIM +define+FUNCTIONAL \
    --top-module tb_dj_ram -Mdir "$build/obj" -o tb_dj_ram \
    "${sources[@]}" > "$build/build.log" 2>&1; then
    built=1
  else
    echo "CHECK ram-build FAIL (see $build/build.log)"
    tail -20 "$build/build.log"
  fi
fi

# the testbench's list against the shipped build
if ! wait "$slang_pid"; then
  echo "CHECK ram-list FAIL (elaboration of the shipped build, see $build/shipped.log)"
  tail -20 "$build/shipped.log"
  exit 1
fi
sed -n 's/.*\$info encountered: RAM \([^ ]* [0-9]* [0-9]* [01]\) dj_build_top\.\(.*\)\.u_ram_report$/\1 \2/p' \
  "$build/shipped.log" | sort > "$build/shipped.txt"
if [ ! -s "$build/shipped.txt" ]; then
  echo "CHECK ram-list FAIL (no wrapper found in the shipped build, see $build/shipped.log)"
  exit 1
fi
reported=$(grep -c '\$info encountered: RAM ' "$build/shipped.log")
if [ "$reported" -ne "$(wc -l < "$build/shipped.txt")" ]; then
  echo "CHECK ram-list FAIL (unparsed report lines in $build/shipped.log)"
  exit 1
fi

if [ "$built" -eq 1 ]; then
  "$build/obj/tb_dj_ram" +verilator+seed+"$seed" +verilator+rand+reset+2 > "$build/run.log" 2>&1
  run_status=$?
else
  run_status=1
  : > "$build/run.log"
fi
grep '^LIST ' "$build/run.log" | while read -r _ kind depth width mask users; do
  for user in $users; do
    echo "$kind $depth $width $mask $user"
  done
done | sort > "$build/listed.txt"

# combination names as the checkers print them
combination() {
  local name="ram-$2x$3-$1"
  [ "$4" = 1 ] && name="$name-mask"
  echo "$name"
}

if [ "$built" -eq 1 ]; then
  if ! diff "$build/listed.txt" "$build/shipped.txt" > "$build/list.diff"; then
    echo "CHECK ram-list FAIL (the testbench list differs from the shipped build, < list, > shipped)"
    cat "$build/list.diff"
    status=1
  else
    echo "CHECK ram-list PASS ($(wc -l < "$build/shipped.txt") instances," \
      "$(cut -d' ' -f1-4 "$build/shipped.txt" | sort -u | wc -l) combinations)"
  fi
fi

# one line per combination of the shipped build
while read -r kind depth width mask; do
  name=$(combination "$kind" "$depth" "$width" "$mask")
  line=$(grep "^CHECK $name " "$build/run.log")
  if [ -n "$line" ]; then
    echo "$line"
    [[ $line == "CHECK $name PASS"* ]] || status=1
  else
    echo "CHECK $name FAIL (not run)"
    status=1
  fi
done < <(cut -d' ' -f1-4 "$build/shipped.txt" | sort -u)

grep -E '^TEST|%Error|%Fatal' "$build/run.log"
if [ "$run_status" -ne 0 ] || ! grep -q '^TEST ram PASS' "$build/run.log"; then
  grep -q '^TEST ram' "$build/run.log" || echo "TEST ram FAIL (exit $run_status, no result line)"
  status=1
fi
exit $status
