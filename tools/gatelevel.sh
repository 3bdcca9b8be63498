#!/usr/bin/env bash
# Gate-level tests of the synthesized top in Poppy: one top-level test of
# tb_hbmc, and tb_xstart, which resets the netlist from x.
# Usage: tools/gatelevel.sh [-G NAME=VALUE]... OUTDIR TEST
# GATELEVEL_NETLIST names a netlist of chw_hbmc to use instead of a new
# synthesis with the same parameters.
set -euo pipefail

params=()
sim_params=()
while [ $# -gt 0 ] && [ "$1" = "-G" ]; do
  params+=(-G "${2:?-G needs NAME=VALUE}")
  sim_params+=("-G${2}")
  shift 2
done
out=${1:?output folder}
test=${2:?test name}

root=$(cd "$(dirname "$0")/.." && pwd)
cells=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts folder}/platforms/asap7/verilog/stdcell
limit=${GATELEVEL_TIME_LIMIT:-3600}

die() {
  echo "gatelevel: $*" >&2
  exit 1
}

command -v poppy >/dev/null || die "poppy not found"
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Synthesis of the whole top
netlist=${GATELEVEL_NETLIST:-}
if [ -z "$netlist" ]; then
  SYNTH_THREADS=${SYNTH_THREADS:-2} "$root/tools/synth.sh" "${params[@]}" chw_hbmc "$out/synth" \
    "$root/rtl/chw_hbmc.f" >"$out/synth_summary.txt" || die "synthesis failed (see $out/synth/synth.log)"
  netlist=$out/synth/chw_hbmc.v
fi
[ -s "$netlist" ] || die "netlist $netlist not found"

# The wrapper in dv/gatelevel takes the name chw_hbmc, so the netlist's top
# is renamed
grep -q '^module chw_hbmc(' "$netlist" || die "$netlist has no module chw_hbmc"
sed 's/^module chw_hbmc(/module chw_hbmc_netlist(/' "$netlist" >"$out/chw_hbmc_netlist.v"

models=()
for model in "$cells"/*RVT*.v; do
  models+=("$model")
done
[ ${#models[@]} -gt 0 ] || die "no cell models in $cells"

# Each run starts every register and memory bit at x, with the cells' delay
# paths and timing checks off
run() {
  local name=$1 top=$2
  shift 2
  local log=$out/$name.log
  local status=0
  (cd "$root" && timeout "$limit" poppy sim --timescale 1ns/1ps -nospecify \
    -D CHW_GATE_LEVEL -F dv/gatelevel/files.f "${models[@]}" "$out/chw_hbmc_netlist.v" \
    --top "$top" "${sim_params[@]}" --seed 1 --cache "$out/cache_$name" "$@") >"$log" 2>&1 || status=$?
  rm -rf "$out/cache_$name"
  if [ $status -eq 0 ] && grep -q '^TEST PASSED' "$log"; then
    echo "PASS $name"
  else
    echo "FAIL $name (exit $status, log $log)"
    return 1
  fi
}

status=0
run "gate_$test" tb_hbmc "+TEST=$test" || status=1
run gate_xstart tb_xstart || status=1
exit $status
