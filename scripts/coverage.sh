#!/usr/bin/env bash
# Line and branch coverage of the RTL under Verilator
# Usage: coverage.sh BUILD_FOLDER [JOBS] [TEST_REGEX]
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:?build folder}
jobs=${2:-2}
filter=${3:-}
runs=${COVERAGE_RUNS:-$jobs}
limit=${COVERAGE_TIME_LIMIT:-1800}
skipped=$root/dv/coverage/skipped_tests.txt
exclusions=$root/dv/coverage/exclusions.txt

for tool in verilator verilator_coverage python3; do
  command -v $tool >/dev/null 2>&1 || { echo "coverage: $tool not found"; exit 1; }
done
for file in "$skipped" "$exclusions"; do
  [ -f "$file" ] || { echo "coverage: $file not found"; exit 1; }
done
mkdir -p "$out/data"
out=$(cd "$out" && pwd)
rm -f "$out"/data/*.dat
: >"$out/results.txt"

# Gcc takes over 20 minutes on the top level at the default -Os, and -O1
# builds it in a fraction of that time with little loss of speed. The unit
# testbenches build four times faster still without optimization, and only
# the random command tests then run for minutes. Loops stay rolled because
# unrolling only copies the counters of each line.
vflags=(--binary --timing --assert --coverage-line --coverage-user
  -Wno-fatal -Wno-lint -Wno-style --unroll-count 4 --timescale 1ns/1ps --build-jobs "$jobs")

# Tests of the lists, less the skipped ones, each with the build it needs
: >"$out/run.txt"
: >"$out/builds.txt"
grep -hv '^\s*#' "$root"/dv/lists/*.list | awk -v filter="$filter" 'NF && (filter == "" || $1 ~ filter)' |
  while read -r name flist top rest; do
    reason=$(awk -v name="$name" '!/^#/ && NF && name ~ ("^" $1 "$") { $1 = ""; print; exit }' "$skipped")
    if [ -n "$reason" ]; then
      echo "SKIP $name:$reason" >>"$out/results.txt"
      continue
    fi
    params=$(printf '%s\n' $rest | grep '^-G' | tr '\n' ' ')
    tag=$(basename "$(dirname "$flist")")_$(basename "$flist" .f)_$top
    tag=$tag$(echo " $params" | sed 's/ *-G/_/g; s/=/_/g; s/ *$//')
    echo "$tag $flist $top $params" >>"$out/builds.txt"
    echo "$tag $name $rest" >>"$out/run.txt"
  done

run_one() {
  local name=$1 binary=$2
  shift 2
  local args=() seed=1 expect_fail=0 word
  for word in "$@"; do
    case $word in
      seed=*) seed=${word#seed=} ;;
      xfail) expect_fail=1 ;;
      -G*) ;;
      *) args+=("$word") ;;
    esac
  done
  local log=$out/$name.log dat=$out/data/$name.dat
  # Registers start at zero. Random values trip the testbench's checks at the
  # first clock edge, before the reset synchronizer has taken the reset.
  (cd "$root" && timeout "$limit" "$binary" +verilator+seed+"$seed" \
    +verilator+error+limit+100 +verilator+coverage+file+"$dat" "${args[@]}") >"$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log" && [ -s "$dat" ]; then
    echo "PASS $name"
  elif [ $expect_fail -eq 1 ] && [ $rc -ne 124 ] && [ -s "$dat" ]; then
    echo "XFAIL $name (known issue, log $log)"
  else
    rm -f "$dat"
    echo "FAIL $name (exit $rc, log $log)"
  fi
}
export -f run_one
export out root limit

# One build per file list, top and parameter set, removed after its tests
sort -u "$out/builds.txt" | while read -r tag flist top params; do
  obj=$out/obj_$tag
  start=$SECONDS
  opt=-O0
  [ "$top" != tb_hbmc ] || opt=-O1
  # shellcheck disable=SC2086
  if ! (cd "$root" && verilator "${vflags[@]}" -MAKEFLAGS "OPT_FAST=$opt OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
      --top-module "$top" $params -F "$flist" --Mdir "$obj" -o "$tag") </dev/null >"$out/build_$tag.log" 2>&1; then
    echo "coverage: build of $tag FAILED (log $out/build_$tag.log)"
    awk -v tag="$tag" '$1 == tag { print "FAIL " $2 " (build failed)" }' "$out/run.txt" |
      tee -a "$out/results.txt"
    rm -rf "$obj"
    continue
  fi
  echo "coverage: built $tag in $((SECONDS - start)) s"
  awk -v tag="$tag" -v binary="$obj/$tag" '$1 == tag { $1 = ""; $2 = $2 " " binary; print }' "$out/run.txt" |
    xargs -r -P "$runs" -L 1 bash -c 'run_one "$@"' _ | tee -a "$out/results.txt"
  echo "coverage: ran the tests of $tag in $((SECONDS - start)) s in all"
  rm -rf "$obj"
done

# Merge and report
status=0
echo "coverage: $(grep -c '^PASS' "$out/results.txt") passed," \
  "$(grep -c '^XFAIL' "$out/results.txt") known failures, $(grep -c '^SKIP' "$out/results.txt") skipped"
if grep -q '^FAIL' "$out/results.txt"; then
  echo "coverage: $(grep -c '^FAIL' "$out/results.txt") tests failed or did not build"
  status=1
fi
mapfile -t data < <(find "$out/data" -name '*.dat' | sort)
if [ ${#data[@]} -eq 0 ]; then
  echo "coverage: no coverage data"
  exit 1
fi
verilator_coverage --write "$out/merged.dat" --write-info "$out/merged.info" "${data[@]}" \
  >"$out/merge.log" 2>&1 || { echo "coverage: merge FAILED (log $out/merge.log)"; exit 1; }
python3 "$root/scripts/coverage_report.py" "$out/merged.info" "$exclusions" "$root" \
  "$out/report.txt" || status=1
exit $status
