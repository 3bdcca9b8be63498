#!/usr/bin/env bash
# Synthesis of one top with gatesyn at the ASAP7 slow corner, with reports
# and a short timing and area summary.
# Usage: tools/synth.sh [-G NAME=VALUE]... TOP OUTDIR FILELIST...
# SYNTH_GOAL=speed builds for the shortest period instead of the clock of the
# constraints, which shows how much room the real critical paths have.
# SYNTH_STAGES=DIR keeps the stage files that the equivalence check takes as
# hints.
set -euo pipefail

params=()
while [ $# -gt 0 ] && [ "$1" = "-G" ]; do
  params+=("${2:?-G needs NAME=VALUE}")
  shift 2
done
top=${1:?top module}
out=${2:?output folder}
shift 2
[ $# -gt 0 ] || { echo "synth: no file list given" >&2; exit 1; }

root=$(cd "$(dirname "$0")/.." && pwd)
sdc=$root/syn/chw_hbmc.sdc
platform=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts folder}/platforms/asap7
nldm=$platform/lib/NLDM
threads=${SYNTH_THREADS:-$(nproc)}
goal=${SYNTH_GOAL:-balanced}
stages=${SYNTH_STAGES:-}

die() {
  echo "synth $top: $*" >&2
  exit 1
}

command -v gatesyn >/dev/null || die "gatesyn not found"
[ -f "$sdc" ] || die "constraints $sdc not found"

# Standard cells first, since the first library sets the units, macros last
libs=()
for kind in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$nldm/asap7sc7p5t_$kind")
done
for macro in fakeregfile_64x64 fakeregfile_32x46; do
  libs+=("$nldm/$macro.lib")
done
for lib in "${libs[@]}"; do
  [ -f "$lib" ] || die "library $lib not found"
done

# The router times its wires with the platform's resistance and capacitance.
# Without them gatesyn takes a resistance from the cell sizes that is nearly
# twice the signal wire's, and signals read across a large die then start
# hundreds of picoseconds late in its estimate.
wire_rc=$platform/setRC.tcl
[ -f "$wire_rc" ] || die "wire figures $wire_rc not found"

# Flatten the file lists. Paths inside a -F list count from its folder,
# paths inside a -f list from the current folder.
sources=()
flatten() {
  local list base line first rest
  list=$(realpath "$1")
  base=$(dirname "$list")
  [ -f "$list" ] || die "file list $1 not found"
  while read -r first rest; do
    case "$first" in
      '' | '#'* | '//'*) ;;
      -F) flatten "$(cd "$base" && realpath "$rest")" ;;
      -f) flatten "$(realpath "$rest")" ;;
      -* | +*) die "option '$first' in $list is not handled" ;;
      *)
        line=$(cd "$base" && realpath "$first")
        [ -f "$line" ] || die "source $first of $list not found"
        sources+=("$line")
        ;;
    esac
  done <"$list"
}
for list in "$@"; do
  flatten "$list"
done
[ ${#sources[@]} -gt 0 ] || die "the file lists name no source"

mkdir -p "$out"
out=$(cd "$out" && pwd)
if [ -n "$stages" ]; then
  mkdir -p "$stages"
  stages=$(cd "$stages" && pwd)
fi
rm -f "$out"/*.rpt "$out/$top.v" "$out/summary.txt" "$out/run.json"
script=$out/synth.tcl
log=$out/synth.log

parameter_words=""
for word in "${params[@]}"; do
  parameter_words+=" -parameter $word"
done

cat >"$script" <<EOF
set_thread_count $threads
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {${libs[*]}}
flow_source $wire_rc
read_rtl -top $top -define CHW_RAM_MACROS$parameter_words {${sources[*]}}
read_sdc $sdc
synthesize -goal $goal${stages:+ -stages $stages}

report_results > $out/results.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_checks -as_given -path_count 20 -format end > $out/endpoints.rpt
report_checks -as_given -path_count 5 > $out/paths.rpt
report_cell_usage -flat > $out/cells.rpt
report_memories > $out/memories.rpt
report_check_types > $out/design_rules.rpt

# Every port but the clock and the reset must start or end a timed path,
# unless it reads or drives no register or port (constants and unread bits)
set untimed {}
set unread {}
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name \$port]
  if {\$name in {clk rst_n}} continue
  if {[get_property \$port slack_max] < 1e29} continue
  if {[get_property \$port direction] eq "input"} {
    set cone [get_fanout -from \$port -endpoints_only]
  } else {
    set cone [get_fanin -to \$port -startpoints_only]
  }
  if {[llength \$cone] == 0} { lappend unread \$name } else { lappend untimed \$name }
}
set file [open $out/ports.rpt w]
puts \$file "ports: [llength [concat [all_inputs] [all_outputs]]]"
puts \$file "untimed: [llength \$untimed]"
foreach name \$untimed { puts \$file "  \$name" }
puts \$file "without logic: [llength \$unread]"
foreach name \$unread { puts \$file "  \$name" }
close \$file
puts "port timing: [llength [concat [all_inputs] [all_outputs]]] ports, [llength \$untimed] untimed, [llength \$unread] without logic"

write_netlist $out/$top.v
EOF

echo "synth $top: ${params[*]:-default parameters}, goal $goal, log $log"
status=0
gatesyn --run-record "$out/run.json" "$script" >"$log" 2>&1 || status=$?
if [ $status -ne 0 ]; then
  grep -m 20 -E '^(Error|error|Warning: \[SDC)' "$log" >&2 || true
  tail -n 5 "$log" >&2
  die "gatesyn ended with exit code $status"
fi
if grep -qE '^(Error|error)' "$log"; then
  grep -m 20 -E '^(Error|error)' "$log" >&2 || true
  die "gatesyn printed errors"
fi
if grep -q 'SDC-00[236]' "$log"; then
  grep -m 20 'SDC-00[236]' "$log" >&2 || true
  die "constraints were not applied in full"
fi
# Each report must hold its own section, since a report that fails is
# left with its header alone
check_report() {
  local name=$1 pattern=$2
  [ -f "$out/$name.rpt" ] || die "report $name.rpt is missing"
  grep -qE "$pattern" "$out/$name.rpt" || die "report $name.rpt has no '$pattern' section"
}
check_report results '^worst slack'
check_report estimate '^Path from'
check_report endpoints '^Endpoint'
check_report paths 'slack'
check_report cells ' cells$'
check_report memories '^# generated-by'
check_report design_rules '^max_slew'
check_report ports '^untimed:'
[ -s "$out/$top.v" ] || die "no netlist written"
grep -q 'FLOW-040' "$log" || die "no result note in the log"

untimed=$(awk '/^untimed:/ {print $2}' "$out/ports.rpt")
[ "$untimed" = 0 ] || {
  sed -n '1,22p' "$out/ports.rpt" >&2
  die "$untimed ports have no timed path"
}

# Summary
{
  echo "top: $top ${params[*]:-}, goal $goal"
  grep -E 'FLOW-04[012]' "$log" | sed 's/^Note: //'
  cat "$out/results.rpt"
  echo "macros:"
  grep 'fakeregfile_' "$out/cells.rpt" || echo "  none"
  echo "ports: $(head -1 "$out/ports.rpt" | cut -d' ' -f2), untimed: $untimed"
  echo "latest paths by the layout estimate:"
  grep -m 8 '^Path from' "$out/estimate.rpt"
  echo "worst endpoints, ideal clocks before repair:"
  head -n 8 "$out/endpoints.rpt"
} >"$out/summary.txt"
cat "$out/summary.txt"
