#!/usr/bin/env bash
# Equivalence of a routed netlist with its RTL by eqcheck, against a
# reference that gatesyn writes from the same sources and parameters.
# Usage: tools/equiv.sh [-G NAME=VALUE]... TOP OUTDIR FILELIST...
# OUTDIR is the folder of tools/pnr.sh, with routed.v and the stage files.
# EQUIV_NETLIST names another netlist of OUTDIR (synth/TOP.v, say).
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
