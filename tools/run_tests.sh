#!/usr/bin/env bash
# Runs every test in a test list with the team simulator and prints one
# summary line. A test passes only if the simulator exits 0 and the log ends
# with the testbench's pass line.
set -u
lists=${1:?test lists}
build=${2:?build folder}
jobs=${3:-$(nproc)}
filter=${4:-}
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)
# A list argument names files of the build folder as @BUILD@
build_root=$(dirname "$build")
rm -rf "$build/cache" "$build/first.txt" "$build/rest.txt"
mkdir -p "$build/cache"

# Name of a build's cache folder, from a test line's file list, top and
# options; plusargs, the seed and the xfail mark are not part of the build
build_tag() {
  local flist=$1 top=$2 word options=()
  shift 2
  for word in "$@"; do
    case $word in
      seed=* | xfail | +*) ;;
      *) options+=("$word") ;;
    esac
  done
  printf '%s_' "$flist" "$top" "${options[@]}" | tr -c 'A-Za-z0-9_=\n' '_'
}
export -f build_tag

# Each test's build: its file list, top and options other than plusargs.
# The first test of a build compiles it into a cache, and the other tests
# of the build share that folder. A run never writes a cache file in place
# but links a new file over the old name, so tests side by side always read
# whole files.
run_one() {
  local name=$1 flist=$2 top=$3
  shift 3
  local log="$build/$name.log"
  local seed=1 args=() options=() expect_fail=0 word
  for word in "$@"; do
    case $word in
      seed=*) seed=${word#seed=} ;;
      xfail) expect_fail=1 ;;
      +*) args+=("${word//@BUILD@/$build_root}") ;;
      *) options+=("$word") ;;
    esac
  done
  local cache
  cache=${FAMILY_CACHE:-$build/cache/$(build_tag "$flist" "$top" "${options[@]}")}
  local start=$SECONDS
  if [ "${RUN_PHASE:-}" = first ]; then
    rm -rf "$cache" && mkdir -p "$cache"
  fi
  # Each test runs on one simulation thread and one build thread. Poppy's
  # default of several threads gave the same logs but cost up to four times
  # the processor time (a large-build pwr_down took 45 s against 12 s), and
  # the tests already fill the cores side by side. Even with the image in the
  # cache a run keeps one thread compiling beside the simulation, and more
  # build threads only crowd the other tests.
  local TIMEFORMAT='%0U %0S' rc cpu
  cpu=$( { time (cd "$root" && scripts/slot.sh timeout 1800 poppy sim --timescale 1ns/1ps --threads "$SIM_THREADS" --build-threads 1 \
     -F "$flist" --top "$top" --seed "$seed" --cache "$cache" "${options[@]}" "${args[@]}" >"$log" 2>&1;
     echo $? >"$log.rc"); } 2>&1)
  rc=$(cat "$log.rc")
  rm -f "$log.rc"
  # Processor time is printed beside wall time because it predicts an
  # unloaded run
  local took="$((SECONDS - start)) s, cpu $(( ${cpu% *} + ${cpu#* } )) s"
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log"; then
    echo "PASS $name ($took)"
  elif [ $expect_fail -eq 1 ]; then
    echo "XFAIL $name (known issue, $took, log $log)"
  else
    echo "FAIL $name (exit $rc, $took, log $log)"
  fi
}
export -f run_one

# The other tests run in families, one per build and +TEST name, one test
# after another on a folder of the family's own, so that each test after
# the first starts with the .link code its sibling built. On 22 top-level
# tests this took 417 s of processor time against 636 s from the build's
# folder, with the same logs. The family's folder starts as hard links to
# the build's folder, which a run never changes in place, and is removed at
# the family's end.
run_family() {
  local list=$1 first words
  FAMILY_CACHE=$(mktemp -d "$build/cache/family.XXXXXX")
  export FAMILY_CACHE
  read -r -a first <"$list"
  cp -al "$build/cache/$(build_tag "${first[@]:1}")/." "$FAMILY_CACHE/" 2>/dev/null
  while read -r -a words; do
    run_one "${words[@]}" </dev/null
  done <"$list"
  rm -rf "$FAMILY_CACHE"
}
export -f run_family
SIM_THREADS=${SIM_THREADS:-1}
export build root build_root SIM_THREADS

# Selected tests, the top-level ones first because they run longest
cat $lists | grep -v '^\s*#' | grep -v '^\s*$' | awk -v filter="$filter" 'filter == "" || $1 ~ filter' |
  awk '{ print ($3 == "tb_hbmc" ? 0 : 1), NR, $0 }' | sort -k1,1n -k2,2n | cut -d' ' -f3- \
  >"$build/selected.txt"

# First test of each build, then the rest
awk '{ key = $2 " " $3; for (i = 4; i <= NF; i++) if ($i !~ /^(\+|seed=|xfail$)/) key = key " " $i }
     !(key in seen) { seen[key] = 1; print > first; next } { print > rest }' \
  first="$build/first.txt" rest="$build/rest.txt" "$build/selected.txt"
touch "$build/first.txt" "$build/rest.txt"
start=$SECONDS
RUN_PHASE=first xargs -r -P "$jobs" -L 1 bash -c 'run_one "$@"' _ <"$build/first.txt" |
  tee "$build/results.txt"
echo "tests: $(wc -l <"$build/first.txt") builds compiled and first tests run in $((SECONDS - start)) s"
rm -rf "$build/families" && mkdir -p "$build/families"
awk '{ key = $2 " " $3; name = $1; for (i = 4; i <= NF; i++) {
         if ($i !~ /^(\+|seed=|xfail$)/) key = key " " $i
         if ($i ~ /^\+TEST=/) name = $i }
       key = key " " name
       if (!(key in family)) { family[key] = ++count; size[count] = 0 }
       file = dir "/" family[key] ".txt"; size[family[key]]++; print >> file; close(file) }
     END { for (n = 1; n <= count; n++) print size[n], n }' dir="$build/families" "$build/rest.txt" |
  sort -k1,1nr -k2,2n | awk -v dir="$build/families" '{ print dir "/" $2 ".txt" }' >"$build/families.txt"
xargs -r -P "$jobs" -L 1 bash -c 'run_family "$1"' _ <"$build/families.txt" | tee -a "$build/results.txt"
echo "tests: $(wc -l <"$build/selected.txt") tests in $((SECONDS - start)) s"
rm -rf "$build/cache"

passed=$(grep -c '^PASS' "$build/results.txt")
failed=$(grep -c '^FAIL' "$build/results.txt")
xfailed=$(grep -c '^XFAIL' "$build/results.txt")
echo "known failures (listed in the README): $xfailed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
