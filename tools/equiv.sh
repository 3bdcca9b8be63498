#!/usr/bin/env bash
# Equivalence of a routed netlist with its RTL by eqcheck, against a
# reference that gatesyn writes from the same sources and parameters.
# Usage: tools/equiv.sh [-G NAME=VALUE]... TOP OUTDIR FILELIST...
# OUTDIR is the folder of tools/pnr.sh, with routed.v and the stage files.
# EQUIV_NETLIST names another netlist of OUTDIR (synth/TOP.v, say).
# EQUIV_RESET=NAME=LEVEL starts both sides from that reset, held for
# EQUIV_RESET_CYCLES clocks (3). EQUIV_GLITCH_CHECK=off drops eqcheck's
# control rule, which looks for pulses on clocks and clears. EQUIV_STAGES=few
# keeps the read, merged and mapped stages of the ladder, and a list of stage
# names keeps those. EQUIV_MEMORY_GB bounds the checker's memory.
set -euo pipefail

params=()
while [ $# -gt 0 ] && [ "$1" = "-G" ]; do
  params+=(-G "${2:?-G needs NAME=VALUE}")
  shift 2
done
top=${1:?top module}
out=${2:?output folder}
shift 2
[ $# -gt 0 ] || { echo "equiv: no file list given" >&2; exit 1; }

root=$(cd "$(dirname "$0")/.." && pwd)
nldm=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts folder}/platforms/asap7/lib/NLDM
budget=${EQUIV_BUDGET_S:-1800}

die() {
  echo "equiv $top: $*" >&2
  exit 1
}

command -v gatesyn >/dev/null || die "gatesyn not found"
command -v eqcheck >/dev/null || die "eqcheck not found"
out=$(realpath "$out")
netlist=$out/${EQUIV_NETLIST:-routed.v}
[ -s "$netlist" ] || die "netlist $netlist not found"
[ -d "$out/stages" ] || die "stage files $out/stages not found"

# Slow-corner cells and the macros, as in synthesis
libs=()
for kind in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$nldm/asap7sc7p5t_$kind")
done
for macro in fakeregfile_64x64 fakeregfile_32x46; do
  libs+=("$nldm/$macro.lib")
done

# eqcheck refuses inputs in its own folder and paths through links, so it
# runs in a real folder with every input copied one folder below
work=$out/equiv
rm -rf "$work"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v"
cp -r "$out/stages" "$work/in/stages"

# A shorter ladder of stages, for designs whose every stage does not fit
# into memory. The ladder file lists the stages in order, so the lines of
# the others are dropped, and the checker proves each remaining step anew.
if [ -n "${EQUIV_STAGES:-}" ]; then
  ladder=$work/in/stages/ladder.txt
  [ -f "$ladder" ] || die "no ladder.txt in $out/stages"
  stages=$EQUIV_STAGES
  [ "$stages" = few ] && stages="read merged mapped"
  keep="|$(echo "$stages" | tr ' ,' '||')|"
  awk -F'\t' -v keep="$keep" '$1 != "stage" || index(keep, "|" $2 "|")' "$ladder" >"$ladder.new"
  for stage in $(awk -F'\t' '$1 == "stage" && !index(keep, "|" $2 "|") {print $3}' keep="$keep" "$ladder"); do
    rm -f "$work/in/stages/$stage"
  done
  mv "$ladder.new" "$ladder"
  kept=$(awk -F'\t' '$1 == "stage"' "$ladder" | wc -l)
  [ "$kept" -gt 0 ] || die "EQUIV_STAGES '$stages' names no stage of the ladder"
fi

lists=()
for list in "$@"; do
  [ -f "$list" ] || die "file list $list not found"
  lists+=(-F "$(realpath "$list")")
done
lib_args=()
for lib in "${libs[@]}"; do
  [ -f "$lib" ] || die "library $lib not found"
  lib_args+=(--lib "$lib")
done

(
  cd "$work"
  gatesyn ref --top "$top" "${lib_args[@]}" "${params[@]}" -D CHW_RAM_MACROS \
    --findings in/findings.txt -o in/ref.v "${lists[@]}"
) >"$work/ref.log" 2>&1 || {
  tail -n 20 "$work/ref.log" >&2
  die "the reference was not written"
}
[ -s "$work/in/ref.v" ] || die "the reference is empty"
[ -f "$work/in/ref.v.boxes" ] || die "the reference has no box file"

# An x, undriven net or unchecked case in the RTL may take any value in
# the netlist, so these findings turn golden_x to dont_care
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$work/in/findings.txt"; then
  golden_x=dont_care
fi
if grep -qE '^(z|latch|stop)\b' "$work/in/findings.txt"; then
  grep -E '^(z|latch|stop)\b' "$work/in/findings.txt" >&2
  die "the reference has findings that the check cannot take"
fi

quoted_libs=$(printf "'%s', " "${libs[@]}")
cat >"$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${quoted_libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $budget
threads: ${EQUIV_THREADS:-2}
report_json: result.json
log_file: eqcheck.log
JOB
# What the job assumes beyond the units' check, one plain line each, for the
# layout report
: >"$work/limits.txt"
if [ -n "${EQUIV_RESET:-}" ]; then
  reset_name=${EQUIV_RESET%%=*}
  reset_level=${EQUIV_RESET#*=}
  case $reset_level in
    0 | 1) ;;
    *) die "EQUIV_RESET must read NAME=0 or NAME=1" ;;
  esac
  printf 'reset: {%s: %s}\nreset_cycles: %s\n' "$reset_name" "$reset_level" \
    "${EQUIV_RESET_CYCLES:-3}" >>"$work/job.yaml"
  echo "from reset" >>"$work/limits.txt"
fi
if [ "${EQUIV_GLITCH_CHECK:-on}" = off ]; then
  echo "control_rule: off" >>"$work/job.yaml"
  echo "no glitch check" >>"$work/limits.txt"
fi
if [ -n "${EQUIV_MEMORY_GB:-}" ]; then
  echo "budget_rss_gb: $EQUIV_MEMORY_GB" >>"$work/job.yaml"
fi

echo "equiv $top: $(basename "$netlist") against the RTL, golden_x $golden_x, log $work/eqcheck.out"
status=0
(cd "$work" && eqcheck --config job.yaml) >"$work/eqcheck.out" 2>&1 || status=$?
tail -n 5 "$work/eqcheck.out"
case $status in
  0) echo "equiv $top: PASS" ;;
  1) die "FAIL, not equivalent (exit 1)" ;;
  2) die "FAIL, no answer within the budget (exit 2)" ;;
  *) die "FAIL, the check could not run (exit $status)" ;;
esac
