#!/usr/bin/env bash
# Line and branch coverage of the RTL under Verilator
# Usage: coverage.sh BUILD_FOLDER [JOBS] [TEST_REGEX]
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:?build folder}
jobs=${2:-2}
filter=${3:-}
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

# Builds generate C++ only, and make compiles it in a second step that can
# take several job slots. Loops stay rolled because unrolling only copies
# the counters of each line. Verilator keeps the training bench's toggle
# count, a function with a ref argument, as a call, and refuses that call's
# read of a bench variable as unsupported (IMPURE). The waiver lets it
# through, and the bench's own checks still judge the result.
vflags=(--main --exe --timing --assert --coverage-line --coverage-user
  -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE --unroll-count 4 --timescale 1ns/1ps
  --output-split 20000 --output-split-cfuncs 2000)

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
      *) args+=("${word//@BUILD@/$build_root}") ;;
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
  elif [ $expect_fail -eq 1 ] && [ $rc -ne 124 ]; then
    # A known failure that stops at the assertion error limit writes no
    # counts, so it fails as listed and adds nothing to the figure
    echo "XFAIL $name (known issue, stopped without coverage data, log $log)"
  else
    rm -f "$dat"
    echo "FAIL $name (exit $rc, log $log)"
  fi
}
export -f run_one

# A list argument names files of the build folder as @BUILD@
build_root=$(dirname "$out")
export out root limit build_root

# Every Verilator run, compile job and test takes a job slot. CI shares its
# slots among its steps, and a run outside CI makes JOBS slots of its own.
if [ -z "${CI_SLOTS_DIR:-}" ]; then
  rm -rf "$out/slots"
  mkdir -p "$out/slots"
  for slot in $(seq "$jobs"); do : >"$out/slots/slot.$slot"; done
  export CI_SLOTS_DIR=$out/slots
fi
slot_total=$(find "$CI_SLOTS_DIR" -name 'slot.*' | wc -l)
top_jobs=$(( slot_total < 4 ? slot_total : 4 ))

# Compile a generated model. The top level compiles with up to four jobs at
# -O1, except for files over 8 MB, which are built without optimization and
# with the precompiled header of the slow files, built with the same flags.
# Those hold the testbench's test sequences as one coroutine that gcc cannot
# split, which alone took over 15 minutes at -O1 and runs very little.
# Unit testbenches compile without optimization, with one job each, except
# the training, queue and slot-packer benches, whose random and sweep tests
# run for minutes each without it and pay for the slower compile many times.
compile_model() {
  local obj=$1 top=$2 tag=$3 file opt=-O0 jobs=1 big=()
  local wrapper=$obj/coverage.mk
  if [ "$top" = tb_hbmc ]; then
    opt=-O1
    jobs=$top_jobs
  elif [[ $top == tb_train || $top == tb_slot_pack || $top == chw_txq_tb_* ]]; then
    opt=-O1
  fi
  {
    echo "include V$top.mk"
    echo "OPT_FAST = $opt"
    echo "OPT_SLOW = -O0"
    echo "OPT_GLOBAL = -O1"
    for file in $(sed -n '/^VM_CLASSES_FAST/,/^$/p' "$obj/V${top}_classes.mk" | grep -v '[=:]' | tr -d '\\'); do
      if [ "$(stat -c %s "$obj/$file.cpp")" -gt 8000000 ]; then
        echo "$file.o: private OPT_FAST = -O0"
        echo "$file.o: private VK_PCH_I_FAST = \$(VK_PCH_I_SLOW)"
        echo "$file.o: V${top}__pch.h.slow.gch"
        big+=("$file.o")
      fi
    done
  } >"$wrapper"
  # The large files are the longest compiles, so they are named first
  SLOT_COUNT=$jobs scripts/slot.sh make -C "$obj" -f coverage.mk -j "$jobs" "${big[@]}" "$tag"
}
export -f compile_model
export top_jobs

# One build per file list, top and parameter set, removed after its tests
build_one() {
  local tag=$1 flist=$2 top=$3
  shift 3
  local obj=$out/obj_$tag list=$out/lists/$tag.f start=$SECONDS cpu
  local TIMEFORMAT='%0U %0S'
  flatten "$root/$flist" | grep -v -x -F -f <(printf '%s\n' $drop_files | sed "s|^|$root/|") \
    >"$list" || true
  cpu=$( { time (cd "$root" && scripts/slot.sh verilator "${vflags[@]}" --build-jobs "$top_jobs" \
      --top-module "$top" "$@" -f "$list" --Mdir "$obj" -o "$tag" </dev/null >"$out/build_$tag.log" 2>&1 &&
      compile_model "$obj" "$top" "$tag" </dev/null >>"$out/build_$tag.log" 2>&1;
      echo $? >"$out/build_$tag.rc"); } 2>&1)
  if [ "$(cat "$out/build_$tag.rc")" != 0 ] || [ ! -x "$obj/$tag" ]; then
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
    xargs -r -P "$slot_total" -L 1 bash -c 'run_one "$@"' _ | tee -a "$out/results.txt"
  echo "coverage: ran the tests of $tag in $((SECONDS - start)) s"
  rm -rf "$obj"
}
export -f build_one flatten
export drop_files slot_total
printf '%s\n' "${vflags[@]}" >"$out/vflags.txt"

# All builds start at once and wait for their slots, the top-level ones
# first because they take longest. (xargs reads a line that ends in a blank
# as continued on the next line.)
sed 's/ *$//' "$out/builds.txt" | sort -u | awk -v large="$large" '{ print ($3 != "tb_hbmc" ? 2 : index($0, large) ? 0 : 1), $0 }' |
  sort -k1,1n | cut -d' ' -f2- |
  while read -r line; do
    echo "$line"
    sleep 1
  done |
  xargs -r -P 0 -L 1 bash -c 'mapfile -t vflags <"$out/vflags.txt"; build_one "$@"' _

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
rm -rf "$out/annotate"
verilator_coverage --annotate "$out/annotate" --annotate-min 1 "$out/merged.dat" \
  >"$out/annotate.log" 2>&1 || { echo "coverage: annotation FAILED (log $out/annotate.log)"; status=1; }
python3 "$root/scripts/coverage_report.py" "$out/merged.info" "$exclusions" "$root" \
  "$out/report.txt" "$plan" "$uncovered" "$out" || status=1
exit $status
