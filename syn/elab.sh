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

# Two runs in one folder would append to one report and both fail or pass on mixed counts.
# Yosys inherits the lock, so a run whose script was killed holds the folder until it ends.
exec 9> "$build/elab.lock"
flock -n 9 || fail "another elab run is using $build"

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

# Yosys runs in the background so that a stop of this script also stops it. A background
# job of a script ignores SIGINT and outlives the script otherwise.
rm -f "$report" "$log"
yosys -q -l "$log" -s "$build/elab.ys" > /dev/null 2>&1 &
yosys_pid=$!
trap 'kill "$yosys_pid" 2> /dev/null; fail "stopped"' INT TERM HUP
wait "$yosys_pid"
status=$?
trap - INT TERM HUP
[ -s "$report" ] || fail "yosys exit $status before the report, see $log"
[ "$status" -eq 0 ] || fail "yosys exit $status, see $log"

# report
mapfile -t counts < <(grep -E 'objects\.$' "$report")
[ "${#counts[@]}" -eq 4 ] || fail "${#counts[@]} count lines in $report, 4 expected"
for line in "${counts[@]}"; do
  [[ $line =~ ^[0-9]+\ objects\.$ ]] || fail "malformed count line '$line' in $report"
done
undriven=${counts[0]%% *}
latches=${counts[1]%% *}
stray_latches=${counts[2]%% *}
cells=${counts[3]%% *}
mapfile -t summary < <(grep -E '^Found and reported' "$report")
[ "${#summary[@]}" -eq 1 ] || fail "${#summary[@]} check summaries in $report, 1 expected"
[[ ${summary[0]} =~ ^Found\ and\ reported\ ([0-9]+)\ problems\.$ ]] \
  || fail "malformed check summary '${summary[0]}' in $report"
problems=${BASH_REMATCH[1]}

echo "elab $cfg: $cells cells, $undriven undriven variables, $latches latches" \
  "($stray_latches outside dj_clkgate), $problems check problems"
if [ "$undriven" -ne 0 ] || [ "$stray_latches" -ne 0 ] || [ "$problems" -ne 0 ]; then
  grep -vE '^[0-9]+ objects|anyseq|setundef|Anyseq' "$report" | grep -E '/|^Warning' | head -40
  fail "design check"
fi
echo "elab $cfg: PASS"
