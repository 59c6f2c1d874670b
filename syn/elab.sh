#!/usr/bin/env bash
# usage: syn/elab.sh BUILD_DIR [CFG]
set -u -o pipefail

build=$(mkdir -p "${1:?build folder}" && cd "$1" && pwd) || exit 1
cd "$(dirname "$0")/.."
cfg=${2:-DJ_CFG_SHIP}
top=dj_build_top
export TMPDIR=/tmp

fail() {
  echo "elab $cfg: FAIL ($1)"
  exit 1
}

command -v yosys > /dev/null || fail "yosys not found"

# file list
source syn/file_list.sh
read_file_list
[ -f dv/lint/dj_build_top.sv ] || fail "dv/lint/dj_build_top.sv missing"
files+=(dv/lint/dj_build_top.sv)

log=$build/elab.log
report=$build/elab.rpt

# read_slang drives an unassigned variable, or the unassigned bits of one, from an x buffer,
# so those buffers are counted as undriven before any pass can fold them away. Latches are
# counted and the checks run before opt_clean, so dead logic is checked as well.
latch_cells='t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_* %u %u %u %u'
cat > "$build/elab.ys" << EOF
read_verilog -lib syn/dj_tech_stubs.v
read_slang -DSYNTHESIS -DDJ_BUILD_CFG=$cfg --top $top ${files[*]}
hierarchy -check -top $top
setundef -anyseq t:\$buf
tee -o $report select -count t:\$anyseq
tee -a $report select -list t:\$anyseq %co:+[Y] %co:+[A] %co:+[Y]
proc
tee -a $report select -count $latch_cells
tee -a $report select -count $latch_cells w:*.en_latched %ci1:+\$dlatch[Q] %d
tee -a $report select -list $latch_cells
flatten
tee -a $report select -count t:*
tee -a $report check
EOF

rm -f "$report"
yosys -q -l "$log" -s "$build/elab.ys" > /dev/null 2>&1
status=$?
[ -s "$report" ] || fail "yosys exit $status before the report, see $log"
[ "$status" -eq 0 ] || fail "yosys exit $status, see $log"

# report
mapfile -t counts < <(grep -oP '^\d+(?= objects)' "$report")
[ "${#counts[@]}" -eq 4 ] || fail "undriven, latch and cell counts not found in $report"
undriven=${counts[0]}
latches=${counts[1]}
stray_latches=${counts[2]}
cells=${counts[3]}
problems=$(grep -oP '^Found and reported \K\d+(?= problems)' "$report")
[ -n "$problems" ] || fail "check summary not found in $report"

echo "elab $cfg: $cells cells, $undriven undriven variables, $latches latches" \
  "($stray_latches outside dj_clkgate), $problems check problems"
if [ "$undriven" -ne 0 ] || [ "$stray_latches" -ne 0 ] || [ "$problems" -ne 0 ]; then
  grep -vE '^[0-9]+ objects|anyseq|setundef|Anyseq' "$report" | grep -E '/|^Warning' | head -40
  fail "design check"
fi
echo "elab $cfg: PASS"
