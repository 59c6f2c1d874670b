#!/usr/bin/env bash
# usage: syn/syn_part.sh BUILD_DIR [dj_part|dj_shift]
set -u -o pipefail

build=$(mkdir -p "${1:?build folder}" && cd "$1" && pwd) || exit 1
cd "$(dirname "$0")/.."
top=${2:-dj_part}
export TMPDIR=/tmp

fail() {
  echo "syn $top: FAIL ($1)"
  exit 1
}

for tool in yosys openroad sta; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
[ -n "${PDK_ROOT:-}" ] || fail "PDK_ROOT not set"
libs_ref=$PDK_ROOT/ihp-sg13g2/libs.ref
stdcell=$libs_ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
sram_dir=$libs_ref/sg13g2_sram
lefs=($libs_ref/sg13g2_stdcell/lef/sg13g2_tech.lef $libs_ref/sg13g2_stdcell/lef/sg13g2_stdcell.lef)
[ -f "$stdcell" ] || fail "missing $stdcell"

# the macros the RAM wrappers can instantiate
macros=(
  RM_IHPSG13_2P_64x32_c2
  RM_IHPSG13_2P_256x32_c2_bm_bist
  RM_IHPSG13_2P_512x32_c2_bm_bist
  RM_IHPSG13_2P_1024x32_c2_bm_bist
  RM_IHPSG13_1P_64x64_c2_bm_bist
  RM_IHPSG13_1P_256x64_c2_bm_bist
  RM_IHPSG13_1P_512x64_c2_bm_bist
  RM_IHPSG13_1P_1024x64_c2_bm_bist
  RM_IHPSG13_1P_2048x64_c2_bm_bist
)
macro_libs=()
for macro in "${macros[@]}"; do
  lib=$sram_dir/lib/${macro}_slow_1p08V_125C.lib
  [ -f "$lib" ] || fail "missing $lib"
  macro_libs+=("$lib")
  lefs+=("$sram_dir/lef/$macro.lef")
done

case $top in
  dj_part)
    files=()
    while read -r line; do
      line=${line%%#*}
      line=${line//[[:space:]]/}
      [ -n "$line" ] || continue
      [ -f "$line" ] || fail "missing file $line"
      files+=("$line")
    done < rtl/dj_ldpc.f
    params=""
    ;;
  dj_shift)
    files=(rtl/dj_pkg.sv rtl/dj_clkgate.sv rtl/dj_shift.sv)
    params="-G LANE_W=6"
    ;;
  *)
    fail "unknown top"
    ;;
esac

# same exclusions as the reference flow's platform
dont_use="-dont_use sg13g2_lgcp_1 -dont_use sg13g2_sighold -dont_use sg13g2_slgcp_1"
dont_use="$dont_use -dont_use sg13g2_dfrbp_2"
sdc=$(pwd)/syn/dj_part.sdc
period_ps=$(awk '/^set clk_period/ {print $3 * 1000}' "$sdc")
[ -n "$period_ps" ] || fail "no clock period in syn/dj_part.sdc"

# mapping, then buffering and sizing of the logic cones
cat > "$build/abc.script" << EOF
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
  echo "read_liberty -lib $stdcell"
  for lib in "${macro_libs[@]}"; do
    echo "read_liberty -lib $lib"
  done
  echo "read_slang -DSYNTHESIS --top $top $params ${files[*]}"
  echo "hierarchy -check -top $top"
  echo "synth -top $top -flatten"
  echo "dfflibmap -liberty $stdcell $dont_use"
  echo "abc -liberty $stdcell -D $period_ps $dont_use -script $build/abc.script"
  echo "setundef -zero"
  echo "hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO"
  echo "splitnets -ports"
  echo "opt_clean -purge"
  echo "check -assert -mapped"
  echo "tee -o $build/cells.rpt stat -liberty $stdcell"
  echo "write_verilog -noattr -noexpr -nohex -nodec $build/$top.v"
} > "$build/syn.ys"

# ABC leaves ports and flop outputs unbuffered, and some drive thousands of pins (row-state
# slot select), so ports and fanout are repaired before timing. This uses the pre-placement
# mode of repair_design, with wire-load estimates instead of placement.
{
  for lef in "${lefs[@]}"; do
    echo "read_lef $lef"
  done
  echo "read_liberty $stdcell"
  for lib in "${macro_libs[@]}"; do
    echo "read_liberty $lib"
  done
  echo "read_verilog $build/$top.v"
  echo "link_design $top"
  echo "read_sdc $sdc"
  echo "set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}"
  echo "buffer_ports -inputs -outputs"
  echo "repair_design -pre_placement"
  echo "write_verilog $build/${top}_repaired.v"
  echo "exit"
} > "$build/repair.tcl"

{
  echo "read_liberty $stdcell"
  for lib in "${macro_libs[@]}"; do
    echo "read_liberty $lib"
  done
  echo "read_verilog $build/${top}_repaired.v"
  echo "link_design $top"
  echo "read_sdc $sdc"
  echo "report_checks -path_delay max -fields {fanout cap slew} -digits 3"
  echo "report_checks -path_delay min -digits 3"
  echo "report_tns -digits 3"
  echo "report_wns -digits 3"
  echo "report_worst_slack -max -digits 3"
  echo "report_worst_slack -min -digits 3"
  echo "exit"
} > "$build/sta.tcl"

echo "syn $top: synthesis, log in $build/syn.log"
yosys -q -l "$build/syn.log" -s "$build/syn.ys" > /dev/null 2>&1 || fail "yosys, see $build/syn.log"
[ -s "$build/$top.v" ] || fail "no netlist"

echo "syn $top: port buffering and fanout repair, log in $build/repair.log"
openroad -no_splash -exit "$build/repair.tcl" > "$build/repair.log" 2>&1 \
  || fail "openroad, see $build/repair.log"
[ -s "$build/${top}_repaired.v" ] || fail "no repaired netlist"

echo "syn $top: timing, log in $build/sta.log"
sta -no_splash -exit "$build/sta.tcl" > "$build/sta.log" 2>&1 || fail "sta, see $build/sta.log"

# summary
cells=$(awk '$NF == "cells" {count = $1} END {print count}' "$build/cells.rpt")
buffers=$(grep -oP 'Inserted \K\d+(?= (sg13g2_\w+ )?(input |output )?buffers)' "$build/repair.log" | awk '{ sum += $1 } END { print sum + 0 }')
area=$(grep -oP 'Chip area for (top )?module .*: \K[0-9.]+' "$build/cells.rpt" | tail -n 1)
setup=$(grep -oP '^worst slack max \K-?[0-9.]+' "$build/sta.log")
hold=$(grep -oP '^worst slack min \K-?[0-9.]+' "$build/sta.log")
arrival=$(grep -oP '^\s+\K-?[0-9.]+(?=\s+data arrival time)' "$build/sta.log" | head -n 1)
startpoint=$(grep -oP '^Startpoint: \K\S+' "$build/sta.log" | head -n 1)
endpoint=$(grep -oP '^Endpoint: \K\S+' "$build/sta.log" | head -n 1)
[ -n "$cells" ] && [ -n "$setup" ] && [ -n "$hold" ] && [ -n "$arrival" ] \
  || fail "could not read the reports"

{
  echo "top $top"
  echo "cells $cells (after synthesis, plus $buffers buffers from repair)"
  echo "area_um2 $area"
  echo "worst_path $startpoint -> $endpoint"
  echo "worst_arrival_ns $arrival"
  echo "setup_slack_ns $setup"
  echo "hold_slack_ns $hold (ideal clock, before hold repair)"
} | tee "$build/summary.txt"

if awk -v slack="$setup" 'BEGIN { exit !(slack < 0) }'; then
  fail "negative setup slack"
fi
echo "syn $top: PASS"
