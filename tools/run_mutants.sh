#!/usr/bin/env bash
# Runs each mutant of the table whose unit is enabled against its test, in a
# copy of the repository. A mutant is killed only when the testbench reports
# a failure at run time (a check, an assertion or the cycle watchdog). A copy
# that does not build is reported as such and is not a kill.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
table=$root/dv/mutants/mutants.tsv
enabled=$root/dv/mutants/enabled.txt
work=${1:-$root/build/mutants}
jobs=${2:-$(nproc)}
mkdir -p "$work"
# A list argument names files of the build folder as @BUILD@
build_root=$(cd "$(dirname "$work")" && pwd)
[ -f "$table" ] || { echo "missing $table"; exit 1; }
[ -f "$enabled" ] || { echo "missing $enabled"; exit 1; }

run_mutant() {
  local id=$1 unit=$2 test=$3
  local tree=$work/m$id
  rm -rf "$tree"
  mkdir -p "$tree"
  (cd "$root" && git ls-files -z --cached --others --exclude-standard | \
     grep -zv '^build/' | xargs -0 cp --parents -t "$tree")
  if ! python3 "$root/scripts/mutants.py" apply "$id" "$tree" >"$tree/apply.log" 2>&1; then
    echo "GONE $id $unit (line gone, see apply.log)"
    return
  fi
  local line
  line=$(awk -v t="$test" '$1 == t' "$root"/dv/lists/*.list | head -n 1)
  [ -n "$line" ] || { echo "NOTEST $id $unit ($test not listed)"; return; }
  set -- $line
  local flist=$2 top=$3
  shift 3
  local seed=1 args=()
  for word in "$@"; do
    case $word in
      seed=*) seed=${word#seed=} ;;
      xfail) ;;
      *) args+=("${word//@BUILD@/$build_root}") ;;
    esac
  done
  # One simulation and one build thread, as in the test runner, because each
  # run holds a single job slot. The first error decides the verdict, so the
  # run stops there. Some faults go on to print a million errors or stall
  # the simulator, which cost more than all the passing runs together.
  (cd "$tree" && "$root/scripts/slot.sh" timeout 900 poppy sim --timescale 1ns/1ps --threads 1 \
     --build-threads 1 --stop-after-errors 1 -F "$flist" --top "$top" --seed "$seed" "${args[@]}") \
    >"$tree/sim.log" 2>&1
  local rc=$?
  if grep -qE '^[^ ]+:[0-9]+: error:' "$tree/sim.log"; then
    echo "NOBUILD $id $unit"
  elif [ $rc -ne 0 ] && grep -qE '^(ERROR|FATAL):' "$tree/sim.log"; then
    # The check that fired is the kill. Some faults then hold the simulator
    # in a zero-delay loop until the time-out.
    if [ $rc -eq 124 ]; then
      echo "KILLED $id $unit (a check failed, then the run stalled until the time-out)"
    else
      echo "KILLED $id $unit"
    fi
  elif [ $rc -eq 124 ]; then
    echo "TIMEOUT $id $unit"
  elif [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$tree/sim.log"; then
    echo "SURVIVED $id $unit"
  else
    echo "UNKNOWN $id $unit (exit $rc)"
  fi
  rm -rf "$tree/rtl" "$tree/dv"
}
export -f run_mutant
export root work build_root

tail -n +2 "$table" | while IFS=$'\t' read -r id unit file line kind op old new test; do
  grep -qx "$unit" "$enabled" && printf '%s %s %s\n' "$id" "$unit" "$test"
done | xargs -P "$jobs" -L 1 bash -c 'run_mutant "$@"' _ | sort -n -k2 | tee "$work/results.txt"

# A survivor passes when eqy proves it equal to the RTL (a configuration in
# dv/mutants/equiv), or with a waiver line "id<TAB>reason" (two at most)
waivers=$root/dv/mutants/waivers.tsv
total=$(wc -l < "$work/results.txt")
killed=$(grep -c '^KILLED' "$work/results.txt")
waived=0
proved=0
for id in $(awk '$1 == "SURVIVED" { print $2 }' "$work/results.txt"); do
  if [ -f "$waivers" ] && awk -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$waivers"; then
    echo "WAIVED $id"
    waived=$((waived + 1))
  elif [ -f "$root/dv/mutants/equiv/m$id.eqy" ] &&
       MUTANT_EQUIV_WORK=$work/equiv "$root/scripts/mutant_equiv.sh" "$id" | grep -q "^EQUIVALENT $id"; then
    echo "EQUIVALENT $id"
    proved=$((proved + 1))
  else
    echo "NOT KILLED $id"
  fi
done
[ "$waived" -le 2 ] || { echo "more than two waived survivors"; exit 1; }
echo "mutants run: $total, killed: $killed, proved equivalent: $proved, waived: $waived, failed: $((total - killed - proved - waived))"
[ "$total" -gt 0 ] && [ $((killed + proved + waived)) -eq "$total" ]
