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
# A list argument names files of the build folder as @BUILD@
build_root=$(dirname "$build")

run_one() {
  local name=$1 flist=$2 top=$3
  shift 3
  local log="$build/$name.log"
  local seed=1
  local args=()
  local expect_fail=0
  for word in "$@"; do
    case $word in
      seed=*) seed=${word#seed=} ;;
      xfail) expect_fail=1 ;;
      *) args+=("${word//@BUILD@/$build_root}") ;;
    esac
  done
  (cd "$root" && timeout 1800 poppy sim --timescale 1ns/1ps -F "$flist" --top "$top" \
     --seed "$seed" --cache "$build/cache_$name" "${args[@]}") >"$log" 2>&1
  local rc=$?
  rm -rf "$build/cache_$name"
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log"; then
    echo "PASS $name"
  elif [ $expect_fail -eq 1 ]; then
    echo "XFAIL $name (known issue, log $log)"
  else
    echo "FAIL $name (exit $rc, log $log)"
  fi
}
export -f run_one
export build root build_root

cat $lists | grep -v '^\s*#' | grep -v '^\s*$' | awk -v filter="$filter" 'filter == "" || $1 ~ filter'  |
  xargs -r -P "$jobs" -L 1 bash -c 'run_one "$@"' _ | tee "$build/results.txt"
passed=$(grep -c '^PASS' "$build/results.txt")
failed=$(grep -c '^FAIL' "$build/results.txt")
xfailed=$(grep -c '^XFAIL' "$build/results.txt")
echo "known failures (listed in the README): $xfailed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
