#!/usr/bin/env bash
# usage: syn/synth.sh BUILD_DIR [dj_ldpc|dj_part|dj_shift]
set -u -o pipefail

build=$(mkdir -p "${1:?build folder}" && cd "$1" && pwd) || exit 1
cd "$(dirname "$0")/.."
top=${2:-dj_ldpc}
export TMPDIR=/tmp

fail() {
  echo "synth $top: FAIL ($1)"
  exit 1
}

for tool in yosys slang openroad sta python3; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
[ -n "${PDK_ROOT:-}" ] || fail "PDK_ROOT not set"

# libraries
libs_ref=$PDK_ROOT/ihp-sg13g2/libs.ref
stdcell=$libs_ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
stdcell_fast=$libs_ref/sg13g2_stdcell/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
sram_dir=$libs_ref/sg13g2_sram
lefs=($libs_ref/sg13g2_stdcell/lef/sg13g2_tech.lef $libs_ref/sg13g2_stdcell/lef/sg13g2_stdcell.lef)
for file in "$stdcell" "$stdcell_fast" "${lefs[@]}"; do
  [ -f "$file" ] || fail "missing $file"
done

# SRAM macros
source dv/unit/ram/sram_models.sh
macros=("${sram_macros[@]}")
[ "${#macros[@]}" -gt 0 ] || fail "no SRAM macros in syn/sram_macros.txt"
macro_libs=()
macro_libs_fast=()
for macro in "${macros[@]}"; do
  lib=$sram_dir/lib/${macro}_slow_1p08V_125C.lib
  lib_fast=$sram_dir/lib/${macro}_fast_1p32V_m55C.lib
  lef=$sram_dir/lef/$macro.lef
  for file in "$lib" "$lib_fast" "$lef"; do
    [ -f "$file" ] || fail "missing $file"
  done
  macro_libs+=("$lib")
  macro_libs_fast+=("$lib_fast")
  lefs+=("$lef")
done

# file list
source syn/file_list.sh
read_file_list

slang_options=""
case $top in
  dj_ldpc)
    sdc=syn/dj_ldpc.sdc
    ;;
  dj_part)
    sdc=syn/dj_part.sdc
    ;;
  dj_shift)
    files=(rtl/dj_pkg.sv rtl/dj_clkgate.sv rtl/dj_shift.sv)
    slang_options="-G LANE_W=6"
    sdc=syn/dj_part.sdc
    ;;
  *)
    fail "unknown top"
    ;;
esac
[ -f "$sdc" ] || fail "missing $sdc"
period_ps=$(awk '/^set clk_period/ {print $3 * 1000}' "$sdc")
[ -n "$period_ps" ] || fail "no clock period in $sdc"

# same exclusions as the reference flow's platform
dont_use_cells="sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2"
dont_use=""
for cell in $dont_use_cells; do
  dont_use="$dont_use -dont_use $cell"
done

read_libs() {
  local flag=$1
  echo "read_liberty $flag $stdcell"
  for lib in "${macro_libs[@]}"; do
    echo "read_liberty $flag $lib"
  done
}

# A step is skipped only while keep is 1 (set from the source dates), the step's script
# matches the one of its last good run, and its outputs exist. Any step that runs clears
# keep, so every later step runs as well.
keep=0
up_to_date() {
  local script=$1
  shift
  [ "$keep" -eq 1 ] && cmp -s "$script" "$script.done" || return 1
  for output in "$@"; do
    [ -s "$output" ] || return 1
  done
}

# synthesis of one unit
synthesize() {
  local unit=$1 dir=$2 slang_options=$3 flatten=$4
  mkdir -p "$dir"
  printf '%s\n' "${files[@]}" > "$dir/files.f"

  # mapping, then buffering and sizing of the logic cones
  cat > "$dir/abc.script" << EOF
strash
&get -n
&fraig -x
&put
scorr
dc2
dretime
strash
&get -n
&dch -f
&nf -D $period_ps
&put
buffer -p
upsize -D $period_ps
dnsize -D $period_ps
stime -p
EOF

  {
    read_libs -lib
    echo "read_slang -DSYNTHESIS --top $unit $slang_options -f $dir/files.f"
    echo "hierarchy -check -top $unit"
    echo "synth -top $unit $flatten"
    echo "dfflibmap -liberty $stdcell $dont_use"
    echo "abc -liberty $stdcell -D $period_ps $dont_use -script $dir/abc.script"
    echo "setundef -zero"
    echo "hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO"
    echo "opt_clean -purge"
    echo "check -assert -mapped"
    echo "tee -o $dir/cells.rpt stat -top $unit"
    echo "tee -q -o $dir/cells.json stat -json -top $unit"
    echo "write_verilog -noattr -noexpr -nohex -nodec $dir/$unit.v"
  } > "$dir/syn.ys"

  if up_to_date "$dir/syn.ys" "$dir/$unit.v" "$dir/cells.json" "$dir/abc.script"; then
    echo "synth $top: $unit netlist is up to date, kept"
    return
  fi
  rm -f "$dir/syn.ys.done"
  keep=0

  echo "synth $top: $unit synthesis, log in $dir/syn.log"
  yosys -q -l "$dir/syn.log" -s "$dir/syn.ys" > /dev/null 2>&1 || fail "yosys on $unit, see $dir/syn.log"
  [ -s "$dir/$unit.v" ] || fail "no netlist of $unit"
  [ -s "$dir/cells.json" ] || fail "no cell report of $unit"
  cp "$dir/syn.ys" "$dir/syn.ys.done"
}

# ABC leaves ports and flop outputs unbuffered, and some drive thousands of pins (row-state
# slot select), so ports and fanout are repaired before timing. This uses the pre-placement
# mode of repair_design, with wire-load estimates instead of placement.
repair() {
  local unit=$1 dir=$2 unit_sdc=$3 abstract=${4:-}
  {
    for lef in "${lefs[@]}"; do
      echo "read_lef $lef"
    done
    read_libs ""
    if [ -n "$abstract" ]; then
      echo "read_lef $abstract.lef"
      echo "read_liberty $abstract.lib"
    fi
    echo "read_verilog $dir/$unit.v"
    echo "link_design $unit"
    echo "read_sdc $unit_sdc"
    echo "set_dont_use {$dont_use_cells}"
    echo "buffer_ports -inputs -outputs"
    echo "repair_design -pre_placement"
    echo "write_verilog $dir/${unit}_repaired.v"
    echo "exit"
  } > "$dir/repair.tcl"

  if up_to_date "$dir/repair.tcl" "$dir/${unit}_repaired.v"; then
    echo "synth $top: $unit repaired netlist is up to date, kept"
    return
  fi
  rm -f "$dir/repair.tcl.done"
  keep=0

  echo "synth $top: $unit port buffering and fanout repair, log in $dir/repair.log"
  openroad -no_splash -exit "$dir/repair.tcl" > "$dir/repair.log" 2>&1 \
    || fail "openroad on $unit, see $dir/repair.log"
  [ -s "$dir/${unit}_repaired.v" ] || fail "no repaired netlist of $unit"
  cp "$dir/repair.tcl" "$dir/repair.tcl.done"
}

# timing of the linked netlists, setup at the slow corner and hold at the fast corner
time_design() {
  local dir=$1
  shift
  {
    echo "read_liberty -max $stdcell"
    echo "read_liberty -min $stdcell_fast"
    for index in "${!macros[@]}"; do
      echo "read_liberty -max ${macro_libs[$index]}"
      echo "read_liberty -min ${macro_libs_fast[$index]}"
    done
    for netlist in "$@"; do
      echo "read_verilog $netlist"
    done
    echo "link_design -no_black_boxes $top"
    echo "read_sdc $(pwd)/$sdc"
    echo "check_setup -verbose"
    echo "puts \"section setup\""
    echo "report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew} -digits 3"
    echo "puts \"section failing\""
    echo "report_checks -path_delay max -group_path_count 50 -slack_max 0 -format end -digits 3"
    echo "puts \"section hold\""
    echo "report_checks -path_delay min -group_path_count 3 -digits 3"
    echo "puts \"section summary\""
    echo "report_tns -digits 3"
    echo "report_wns -digits 3"
    echo "report_worst_slack -max -digits 3"
    echo "report_worst_slack -min -digits 3"
    echo "puts \"failing endpoints [llength [find_timing_paths -path_delay max -group_path_count 1000000 -slack_max -0.0005]]\""
    echo "exit"
  } > "$dir/sta.tcl"

  echo "synth $top: timing, log in $dir/sta.log"
  sta -no_splash -exit "$dir/sta.tcl" > "$dir/sta.log" 2>&1 || fail "sta, see $dir/sta.log"
}

# Every dj_part instance is the same netlist, because PART only selects assertions, so the
# partition is synthesized and repaired once. The rest of the block sees it through a
# liberty and LEF abstract during its own repair, and the timing run links the real netlist.
part_dir=$build/dj_part
netlists=()
if [ "$top" = dj_ldpc ]; then
  part_netlist=$part_dir/dj_part_repaired.v
  mkdir -p "$part_dir"
  printf '%s\n' "${files[@]}" > "$part_dir/depends.f"
  slang --top dj_part -DSYNTHESIS -q -f "$part_dir/depends.f" syn/dj_tech_stubs.v \
    --Mall "$part_dir/depends.txt" --depfile-trim > "$part_dir/depends.log" 2>&1 \
    || fail "slang on dj_part, see $part_dir/depends.log"
  [ -s "$part_dir/depends.txt" ] || fail "no dependency list of dj_part"
  keep=1
  while read -r file; do
    [ "$part_netlist" -nt "$file" ] || keep=0
  done < <(cat "$part_dir/depends.txt" && echo syn/dj_part.sdc)
  synthesize dj_part "$part_dir" "" -flatten
  repair dj_part "$part_dir" syn/dj_part.sdc
  if [ "$keep" -eq 0 ] || [ ! -s "$part_dir/dj_part.lib" ] || [ ! -s "$part_dir/dj_part.lef" ]; then
    rm -f "$part_dir/dj_part.lib" "$part_dir/dj_part.lef"
    {
      read_libs ""
      echo "read_verilog $part_netlist"
      echo "link_design dj_part"
      echo "read_sdc $(pwd)/syn/dj_part.sdc"
      echo "write_timing_model -library_name dj_part_abstract -cell_name dj_part $part_dir/dj_part.lib"
      echo "exit"
    } > "$part_dir/abstract.tcl"
    sta -no_splash -exit "$part_dir/abstract.tcl" > "$part_dir/abstract.log" 2>&1 \
      || fail "sta abstract of dj_part, see $part_dir/abstract.log"
    [ -s "$part_dir/dj_part.lib" ] || fail "no dj_part abstract"
    python3 syn/abstract_lef.py "$part_dir/dj_part.lib" "$part_dir/dj_part.lef" \
      || fail "no dj_part abstract LEF"
  fi
  keep=0

  # units stay separate modules so that the report can count them
  synthesize dj_ldpc "$build" "--best-effort-hierarchy --blackboxed-module dj_part" ""

  # The black box instances carry every parameter and localparam of dj_part, which the
  # netlist readers reject on a liberty or netlist cell, so the overrides are dropped.
  python3 - "$build/dj_ldpc.v" << 'END' || fail "dj_part instances not found in the dj_ldpc netlist"
import re
import sys

with open(sys.argv[1]) as netlist:
    text = netlist.read()
text, count = re.subn(r"^(\s*dj_part) #\(.*?^\s*\)\s+(\S+)\s+\(", r"\1 \2 (", text,
                      flags=re.M | re.S)
if count == 0:
    sys.exit(1)
with open(sys.argv[1], "w") as netlist:
    netlist.write(text)
END
  repair dj_ldpc "$build" "$sdc" "$part_dir/dj_part"
  netlists=("$part_netlist" "$build/dj_ldpc_repaired.v")
else
  synthesize "$top" "$build" "$slang_options" -flatten
  repair "$top" "$build" "$sdc"
  netlists=("$build/${top}_repaired.v")
fi

time_design "$build" "${netlists[@]}"

python3 syn/synth_report.py --top "$top" --build "$build" --liberty "$stdcell" "${macro_libs[@]}" \
  | tee "$build/summary.txt"
[ "${PIPESTATUS[0]}" -eq 0 ] || fail "report, see $build/summary.txt"

setup=$(grep -oP '^setup_slack_ns \K-?[0-9.]+' "$build/summary.txt")
[ -n "$setup" ] || fail "no setup slack in the summary"
if awk -v slack="$setup" 'BEGIN { exit !(slack < 0) }'; then
  fail "negative setup slack"
fi
echo "synth $top: PASS"
