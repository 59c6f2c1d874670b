#!/usr/bin/env bash
# usage: syn/gate/gate.sh BUILD_DIR [synth|rtl|build|test|reset ...]
set -u -o pipefail

build=$(mkdir -p "${1:?build folder}" && cd "$1" && pwd) || exit 1
shift
self=$(cd "$(dirname "$0")" && pwd)/$(basename "$0")
cd "$(dirname "$self")/../.."
steps=("${@:-synth rtl build test reset}")
steps=(${steps[*]})
export TMPDIR=/tmp

cfg=${GATE_CFG:-DJ_CFG_GATE}
tests=(${GATE_TESTS:-clean random enc_loopback})
seed=${GATE_SEED:-1}
check_cycles=${GATE_CHECK_CYCLES:-60}
netlist=$build/dj_ldpc_gate.v
flat=$build/dj_ldpc_gate_flat.v
cells=$build/sg13g2_stdcell_functional.v

# step runner: elapsed time and peak resident memory of the step and its children
run_step() {
  local name=$1
  local log=$build/$name.log
  local usage=$build/$name.usage
  rm -f "$usage"
  /usr/bin/time -f '%e %M' -o "$usage" "$self" "$build" "@$name" > "$log" 2>&1
  local status=$?
  local seconds=? peak=?
  if [ -s "$usage" ]; then
    read -r seconds peak < <(tail -1 "$usage")
    peak=$((peak / 1024))
  fi
  if [ "$status" -eq 0 ]; then
    echo "CHECK gate-$name PASS (${seconds} s, peak ${peak} MB)"
  else
    echo "CHECK gate-$name FAIL (${seconds} s, peak ${peak} MB, log $log)"
    grep -E '^gate|%Error|ERROR' "$log" | tail -20
  fi
  return "$status"
}

fail() {
  echo "gate: $1"
  exit 1
}

# libraries
[ -n "${PDK_ROOT:-}" ] || fail "PDK_ROOT not set"
stdcell_ref=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell
stdcell=$stdcell_ref/lib/sg13g2_stdcell_slow_1p08V_125C.lib
cell_models=$stdcell_ref/verilog/sg13g2_stdcell.v
cell_udps=$stdcell_ref/verilog/sg13g2_udp.v
for file in "$stdcell" "$cell_models" "$cell_udps"; do
  [ -f "$file" ] || fail "missing $file"
done

source syn/file_list.sh
read_file_list

period_ps=$(awk '/^set clk_period/ {print $3 * 1000}' syn/dj_ldpc.sdc)
[ -n "$period_ps" ] || fail "no clock period in syn/dj_ldpc.sdc"
dont_use=""
for cell in sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2; do
  dont_use="$dont_use -dont_use $cell"
done

# The RAM and clock-gate wrappers stay black boxes in the netlist. The test simulates them
# with their RTL models and the reset check with their synthesis view, and both take the
# macro branch of the RAM wrappers with the kit's SRAM models.
wrappers=(dj_ram_1r1w dj_ram_1rw dj_clkgate)
wrapper_files=()
for module in "${wrappers[@]}"; do
  wrapper_files+=("rtl/$module.sv")
done

source dv/unit/ram/sram_models.sh
find_sram_models

need_sram() {
  [ "${#sram_missing[@]}" -eq 0 ] || fail "kit SRAM models missing in $sram_dir: ${sram_missing[*]}"
}

synth() {
  command -v yosys > /dev/null || fail "yosys not found"
  printf '%s\n' "${files[@]}" dv/lint/dj_build_top.sv > "$build/files.f"
  local blackboxes="" unset="" internal
  for module in "${wrappers[@]}"; do
    blackboxes="$blackboxes --blackboxed-module $module"
  done

  # read_slang gives every instance of a black box the port widths of the first one, so its
  # own black boxes are replaced by parameterized stubs before the hierarchy is checked
  internal=$(python3 syn/gate/stubs.py "$build/wrapper_stubs.sv" "${wrapper_files[@]}") \
    || fail "wrapper stubs"
  for name in $internal; do
    unset="$unset -unset $name"
  done

  cat > "$build/synth.ys" << SCRIPT
read_liberty -lib $stdcell
read_verilog -lib syn/dj_tech_stubs.v
read_slang -DSYNTHESIS -DDJ_BUILD_CFG=$cfg --top dj_build_top --best-effort-hierarchy $blackboxes -f $build/files.f
delete ${wrappers[*]/#/=}
setparam $unset ${wrappers[*]/#/t:}
read_verilog -lib -sv $build/wrapper_stubs.sv
hierarchy -check -top dj_build_top
synth -top dj_build_top
dfflibmap -liberty $stdcell $dont_use
abc -liberty $stdcell -D $period_ps $dont_use
setundef -zero
hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
opt_clean -purge
check -assert -mapped
tee -o $build/cells.rpt stat -top dj_build_top
write_verilog -noattr -noexpr -nohex -nodec $build/netlist_raw.v
SCRIPT
  yosys -q -l "$build/yosys.log" -s "$build/synth.ys" > /dev/null 2>&1 || fail "yosys, see $build/yosys.log"
  if grep -q "Resizing cell port" "$build/yosys.log"; then
    fail "a port connection was resized, see $build/yosys.log"
  fi
  local overrides=()
  for module in "${wrappers[@]}"; do
    overrides+=(--wrapper "$module" "rtl/$module.sv")
  done
  python3 syn/gate/netlist.py "$build/netlist_raw.v" "$netlist" "${overrides[@]}" \
    || fail "netlist clean-up"
  python3 syn/gate/cells.py "$cell_models" "$cells" || fail "cell models"

  # Verilator takes the cells from their liberty functions, flattened into the units. One
  # module instance per cell needs several times the memory and build time.
  cat > "$build/flat.ys" << SCRIPT
read_liberty -ignore_miss_func $stdcell
read_verilog -lib -sv $build/wrapper_stubs.sv
read_verilog $netlist
hierarchy -check -top dj_ldpc
setattr -mod -set keep_hierarchy 1 dj_*
flatten -noscopeinfo
opt_clean -purge
hierarchy -top dj_ldpc
select -assert-none t:sg13g2_*
write_verilog -noattr $flat
SCRIPT
  yosys -q -l "$build/flat.log" -s "$build/flat.ys" > /dev/null 2>&1 \
    || fail "flat netlist, see $build/flat.log"
  grep -E '^ +[0-9]+ +[0-9.]* *cells$|Number of cells' "$build/cells.rpt" | tail -1
}

# the project's testbench on the RTL of the same build, for the port traces
build_rtl_tb() {
  [ -n "${GATE_VERILATOR:-}" ] && [ -n "${GATE_TB_SOURCES:-}" ] \
    || fail "GATE_VERILATOR and GATE_TB_SOURCES are set by make gate"
  local rtl=$build/rtl
  mkdir -p "$rtl"
  rm -f "$rtl/dj_tb"
  echo "gate: RTL testbench build, log in $rtl/build.log"
  # shellcheck disable=SC2086
  $GATE_VERILATOR +define+$cfg -Mdir "$rtl/obj" -o ../dj_tb "${files[@]}" $GATE_TB_SOURCES \
    dv/tb/dj_model_bridge.c > "$rtl/build.log" 2>&1
  [ -x "$rtl/dj_tb" ] || {
    grep -E '%(Error|Warning)' "$rtl/build.log" | head -30
    fail "RTL testbench build"
  }
}

# the project's testbench built on the netlist
build_tb() {
  [ -s "$flat" ] || fail "no flat netlist, run the synth step first"
  need_sram
  [ -n "${GATE_VERILATOR:-}" ] && [ -n "${GATE_TB_SOURCES:-}" ] \
    || fail "GATE_VERILATOR and GATE_TB_SOURCES are set by make gate"
  local tb=$build/tb
  mkdir -p "$tb"
  rm -f "$tb/dj_tb"

  # Only the testbench's own files are taken, because the other bound checkers name RTL
  # units. The activity probes are left out as well, because they are bound to RTL units.
  local sources=()
  for file in $GATE_TB_SOURCES; do
    [[ $file == dv/tb/* && $file != */dj_tb_activity.sv ]] && sources+=("$file")
  done

  # DJ_RAM_MACRO_SIM selects the wrappers' macro branch, and FUNCTIONAL the zero-delay view
  # of the kit models, whose timing-check nets Verilator leaves undriven. The kit models'
  # lint waivers are those of the RAM wrapper test.
  echo "gate: testbench build, log in $tb/build.log"
  # shellcheck disable=SC2086
  $GATE_VERILATOR +define+DJ_GATE +define+$cfg +define+DJ_RAM_MACRO_SIM +define+FUNCTIONAL \
    -Mdir "$tb/obj" -o ../dj_tb -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 \
    syn/gate/dj_gate.vlt dv/unit/ram/dj_ram_macros.vlt rtl/dj_pkg.sv "${sram_files[@]}" \
    "${wrapper_files[@]}" "$flat" "${sources[@]}" dv/tb/dj_model_bridge.c > "$tb/build.log" 2>&1
  [ -x "$tb/dj_tb" ] || {
    grep -E '%(Error|Warning)' "$tb/build.log" | head -30
    fail "testbench build"
  }

  # the macros in the model, against the wrapper instances over 4,096 bits in the netlist
  local rams placed large
  rams=$(python3 syn/gate/rams.py "$netlist") || fail "RAM list of the netlist"
  sed 's/^/gate: RAM /' <<< "$rams"
  large=$(awk '$4 > 4096' <<< "$rams" | wc -l)
  placed=$(cat "$tb/obj"/*.h | grep -o 'g_[0-9]*x[0-9]*__DOT__u_macro' | sort -u \
    | sed 's/__DOT__u_macro//' | tr '\n' ' ')
  echo "gate: macro shapes in the netlist testbench: ${placed:-none}"
  [ "$large" -eq 0 ] || [ -n "$placed" ] || fail "$large RAMs over 4,096 bits and no macro model"
}

# one top-level test on the testbench in a folder, with its log and port trace there
run_test() {
  local dir=$1 name=$2
  rm -f "$dir/$name-$seed.trace"
  timeout "${GATE_TIMEOUT:-3600}" "$dir/dj_tb" +TEST="$name" +SEED="$seed" \
    +PYTHON="${PYTHON:-python3}" +FAIL_DUMP="$dir/$name-$seed.job" +PORT_TRACE="$dir/$name-$seed.trace" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 > "$dir/$name-$seed.log" 2>&1
}

# one top-level test on the netlist
test_netlist() {
  local name=$1
  local tb=$build/tb
  [ -x "$tb/dj_tb" ] || fail "no netlist testbench, run the build step first"
  local log=$tb/$name-$seed.log
  echo "gate: test $name seed $seed, log in $log"
  run_test "$tb" "$name"
  local status=$?
  grep -E '^(STATS|CHECKS|ENC|TEST)' "$log"
  [ "$status" -eq 0 ] && grep -q "^TEST $name PASS" "$log" || fail "test $name, exit $status"
}

# the same test on the RTL, whose port trace must equal the netlist's in every cycle
trace_check() {
  local name=$1
  local rtl=$build/rtl
  local netlist_trace=$build/tb/$name-$seed.trace
  [ -x "$rtl/dj_tb" ] || fail "no RTL testbench, run the rtl step first"
  [ -s "$netlist_trace" ] || fail "no netlist trace of test $name, run the test step first"
  local log=$rtl/$name-$seed.log
  echo "gate: test $name seed $seed on the RTL, log in $log"
  run_test "$rtl" "$name"
  local status=$?
  grep -E '^(STATS|TEST)' "$log"
  [ "$status" -eq 0 ] && grep -q "^TEST $name PASS" "$log" || fail "RTL test $name, exit $status"
  python3 syn/gate/trace_diff.py "$rtl/$name-$seed.trace" "$netlist_trace" \
    || fail "port traces of test $name differ"
}

# the netlist started from x in Icarus, control outputs and first transfers after reset
reset_check() {
  [ -s "$netlist" ] || fail "no netlist, run the synth step first"
  command -v iverilog > /dev/null || fail "iverilog not found"
  command -v verilator > /dev/null || fail "verilator not found"
  local reset=$build/reset
  mkdir -p "$reset"
  rm -f "$reset/dj_gate_widths.svh" "$reset/dj_gate_controls.svh" "$reset/reset.vvp"

  # control bit positions and port fields, taken from the port types of dj_pkg
  verilator --binary -Wno-fatal --top-module dj_gate_ports -Mdir "$reset/ports" -o ports \
    rtl/dj_pkg.sv syn/gate/dj_gate_ports.sv > "$reset/ports.log" 2>&1 || fail "port map build"
  "$reset/ports/ports" +WIDTHS="$reset/dj_gate_widths.svh" +CHECKS="$reset/dj_gate_controls.svh" \
    >> "$reset/ports.log" 2>&1 || fail "port map"
  [ -s "$reset/dj_gate_controls.svh" ] || fail "no control list"

  # SYNTHESIS gives the wrappers' synthesis view, so the RAMs and the clock gate start at x,
  # and it takes the macro branch like DJ_RAM_MACRO_SIM
  need_sram
  echo "gate: Icarus compile, log in $reset/compile.log"
  iverilog -g2012 -DSYNTHESIS -DFUNCTIONAL -o "$reset/reset.vvp" -s dj_gate_reset_tb -I "$reset" \
    "${wrapper_files[@]}" "$netlist" "$cells" "$cell_udps" "${sram_files[@]}" \
    syn/gate/dj_gate_reset_tb.sv > "$reset/compile.log" 2>&1 || {
    head -20 "$reset/compile.log"
    fail "Icarus compile"
  }
  echo "gate: Icarus run, log in $reset/run.log"
  vvp -n "$reset/reset.vvp" +CHECK_CYCLES="$check_cycles" > "$reset/run.log" 2>&1
  grep -E '^gate-reset' "$reset/run.log"
  grep -q '^CHECK gate-reset PASS' "$reset/run.log" || fail "reset check"

  # the same run with reset never asserted must fail
  vvp -n "$reset/reset.vvp" +CHECK_CYCLES="$check_cycles" +SKIP_RESET > "$reset/skip.log" 2>&1
  grep -q '^CHECK gate-reset FAIL' "$reset/skip.log" || fail "the check passed without reset"
  local unknown
  unknown=$(grep -c 'is x or z' "$reset/skip.log")
  echo "gate: without reset the check fails with $unknown control bits unknown"
}

# each step runs in its own process under time
case ${steps[0]} in
  @synth) synth; exit ;;
  @rtl) build_rtl_tb; exit ;;
  @build) build_tb; exit ;;
  @test-*) test_netlist "${steps[0]#@test-}"; exit ;;
  @trace-*) trace_check "${steps[0]#@trace-}"; exit ;;
  @reset) reset_check; exit ;;
esac

# The RTL testbench build runs next to synthesis, which is mostly one process.
status=0
if [[ " ${steps[*]} " == *" build "* || " ${steps[*]} " == *" reset "* ]]; then
  if [ "${#sram_missing[@]}" -eq 0 ]; then
    echo "CHECK gate-sram-models PASS (${#sram_files[@]} files in $sram_dir)"
  else
    echo "CHECK gate-sram-models FAIL (missing in $sram_dir: ${sram_missing[*]})"
    status=1
  fi
fi
rtl_job=""
for step in "${steps[@]}"; do
  case $step in
    synth)
      if [[ " ${steps[*]} " == *" rtl "* ]]; then
        run_step rtl &
        rtl_job=$!
      fi
      run_step synth || { [ -n "$rtl_job" ] && wait "$rtl_job"; exit 1; }
      ;;
    rtl)
      if [ -n "$rtl_job" ]; then
        wait "$rtl_job" || status=1
      else
        run_step rtl || status=1
      fi
      ;;
    build) run_step build || status=1 ;;
    test)
      for name in "${tests[@]}"; do
        run_step "test-$name" || status=1
        run_step "trace-$name" || status=1
      done
      ;;
    reset) run_step reset || status=1 ;;
    *) fail "unknown step $step" ;;
  esac
done
exit $status
