#!/usr/bin/env bash
# Line and branch coverage of the RTL under Verilator
# Usage: coverage.sh BUILD_FOLDER [JOBS] [TEST_REGEX]
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:?build folder}
jobs=${2:-2}
filter=${3:-}
runs=${COVERAGE_RUNS:-2}
builds=$(( (jobs + 1) / 2 ))
# A test may take COVERAGE_TIME_LIMIT seconds of processor time, so that a
# loaded machine does not time it out, and three times that of wall time
limit=${COVERAGE_TIME_LIMIT:-1800}
skipped=$root/dv/coverage/skipped_tests.txt
exclusions=$root/dv/coverage/exclusions.txt
dropped=$root/dv/coverage/dropped_files.txt
plan=$root/dv/coverage/cover_points.txt
uncovered=$root/dv/coverage/uncovered_points.txt
# The large top-level tests run in a build of two channels, which holds every
# line of the four-channel one (doc/verification.rst)
large=${COVERAGE_LARGE:--GNUM_CHANNELS=2 -GSID_BITS=2 -GQUEUE_DEPTH=64}

for tool in verilator verilator_coverage python3; do
  command -v $tool >/dev/null 2>&1 || { echo "coverage: $tool not found"; exit 1; }
done
for file in "$skipped" "$exclusions" "$dropped" "$plan" "$uncovered"; do
  [ -f "$file" ] || { echo "coverage: $file not found"; exit 1; }
done
mkdir -p "$out/data" "$out/deps" "$out/lists"
out=$(cd "$out" && pwd)
rm -f "$out"/data/*.dat "$out"/deps/*.d "$out"/*.log "$out"/lists/*
: >"$out/results.txt"

# A file list with its nested lists expanded, less the files that Verilator
# cannot build (dv/coverage/dropped_files.txt, each with its reason)
flatten() {
  local list=$1 dir word rest
  dir=$(dirname "$list")
  while read -r word rest; do
    case $word in
      '' | '#'* | '//'*) ;;
      -F) flatten "$dir/$rest" ;;
      -f) flatten "$rest" ;;
      +incdir+*) echo "+incdir+$(realpath -m "$dir/${word#+incdir+}")" ;;
      -* | +*) echo "$word $rest" ;;
      *) realpath -m "$dir/$word" ;;
    esac
  done <"$list"
}
drop_files=$(grep -v '^\s*#' "$dropped" | awk 'NF { print $1 }')
for file in $drop_files; do
  [ "$(grep -v '^\s*#' "$dropped" | awk -v f="$file" '$1 == f' | wc -w)" -ge 4 ] ||
    { echo "coverage: $file in $dropped needs a written reason"; exit 1; }
done

# Gcc takes over 20 minutes on the top level at the default -Os, and -O1
# builds it in a fraction of that time with little loss of speed. The unit
# testbenches build four times faster still without optimization, and only
# the random command tests then run for minutes. Loops stay rolled because
# unrolling only copies the counters of each line.
vflags=(--binary --timing --assert --coverage-line --coverage-user
  -Wno-fatal -Wno-lint -Wno-style --unroll-count 4 --timescale 1ns/1ps --build-jobs 2)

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
    [ "$top" != tb_hbmc ] || [ -n "$params" ] || params="$large "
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
  (cd "$root" && scripts/slot.sh timeout $((3 * limit)) bash -c 'ulimit -t "$0" && exec "$@"' \
    "$limit" "$binary" +verilator+seed+"$seed" \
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

# One build per file list, top and parameter set, removed after its tests.
# Builds run side by side, each with two compile jobs and two test runs, and
# the top-level ones start first because they take longest.
build_one() {
  local tag=$1 flist=$2 top=$3
  shift 3
  local obj=$out/obj_$tag list=$out/lists/$tag.f start=$SECONDS opt=-O0 cpu
  local TIMEFORMAT='%0U %0S'
  [ "$top" != tb_hbmc ] || opt=-O1
  flatten "$root/$flist" | grep -v -x -F -f <(printf '%s\n' $drop_files | sed "s|^|$root/|") \
    >"$list" || true
  cpu=$( { time (cd "$root" && scripts/slot.sh verilator "${vflags[@]}" -MAKEFLAGS "OPT_FAST=$opt OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
      --top-module "$top" "$@" -f "$list" --Mdir "$obj" -o "$tag" </dev/null >"$out/build_$tag.log" 2>&1;
      echo $? >"$out/build_$tag.rc"); } 2>&1)
  if [ "$(cat "$out/build_$tag.rc")" != 0 ]; then
    echo "coverage: build of $tag FAILED (log $out/build_$tag.log)"
    awk -v tag="$tag" '$1 == tag { print "FAIL " $2 " (build failed)" }' "$out/run.txt" |
      tee -a "$out/results.txt"
    rm -rf "$obj"
    return
  fi
  cp "$obj"/*__ver.d "$out/deps/$tag.d"
  echo "coverage: built $tag in $((SECONDS - start)) s, cpu $(( ${cpu% *} + ${cpu#* } )) s"
  start=$SECONDS
  awk -v tag="$tag" -v binary="$obj/$tag" '$1 == tag { $1 = ""; $2 = $2 " " binary; print }' "$out/run.txt" |
    xargs -r -P "$runs" -L 1 bash -c 'run_one "$@"' _ | tee -a "$out/results.txt"
  echo "coverage: ran the tests of $tag in $((SECONDS - start)) s"
  rm -rf "$obj"
}
export -f build_one flatten
export drop_files runs
printf '%s\n' "${vflags[@]}" >"$out/vflags.txt"

# (xargs reads a line that ends in a blank as continued on the next line)
sed 's/ *$//' "$out/builds.txt" | sort -u | awk -v large="$large" '{ print ($3 != "tb_hbmc" ? 2 : index($0, large) ? 0 : 1), $0 }' |
  sort -k1,1n | cut -d' ' -f2- |
  xargs -r -P "$builds" -L 1 bash -c 'mapfile -t vflags <"$out/vflags.txt"; build_one "$@"' _

# A dropped file must still be named by some file list
for file in $drop_files; do
  grep -rq -F "$(basename "$file")" "$root/dv" "$root/rtl" --include='*.f' ||
    { echo "coverage: dropped file $file is in no file list, remove its entry"; status=1; }
done

# Merge and report
status=${status:-0}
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
  "$out/report.txt" "$plan" "$uncovered" "$out" || status=1
exit $status
