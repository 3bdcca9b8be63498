#!/usr/bin/env bash
# Runs every SymbiYosys task under dv/formal and prints one summary line
# Usage: formal.sh [BUILD_FOLDER] [JOBS]
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-$root/build/formal}
jobs=${2:-4}
# Each process of a task may take FORMAL_TIME_LIMIT seconds of processor
# time, so that a loaded machine does not time a proof out, and the task
# FORMAL_WALL_LIMIT seconds of wall time. The limit is 720 s because
# refresh_spare_ab, with the round limit in its model, takes about 300 s of
# processor time at its depth of 16 alone and more beside a whole CI run.
limit=${FORMAL_TIME_LIMIT:-720}
wall_limit=${FORMAL_WALL_LIMIT:-1800}

mkdir -p "$out"
out=$(cd "$out" && pwd)

# Tasks of an .sby file, or one empty name when it has none
sby_tasks() {
  awk '/^\[tasks\]/ { on = 1; next } /^\[/ { on = 0 } on && NF { print $1 }' "$1"
}

run_task() {
  local file=$1 task=$2
  local folder name log
  folder=$(dirname "$file")
  name=$(basename "$folder")${task:+_$task}
  log=$out/$name.log
  local start rc status cpu TIMEFORMAT='%0U %0S'
  start=$SECONDS
  cpu=$( { time (cd "$folder" && "$root/scripts/slot.sh" timeout "$wall_limit" \
    bash -c 'ulimit -t "$0" && exec "$@"' "$limit" sby -f -d "$out/$name" "$(basename "$file")" $task \
    >"$log" 2>&1; echo $? >"$log.rc"); } 2>&1)
  rc=$(cat "$log.rc")
  rm -f "$log.rc"
  status=$(awk '{ print $1 }' "$out/$name/status" 2>/dev/null)
  [ -n "$status" ] || status=ERROR
  [ "$rc" -ne 124 ] || status=TIMEOUT
  ! grep -q 'returncode=-24' "$log" || status=TIMEOUT
  if [ $rc -eq 0 ] && [ "$status" = PASS ] && grep -q 'DONE (PASS' "$log"; then
    status=PASS
  elif [ "$status" = PASS ]; then
    status=ERROR
  fi
  echo "$name $status $((SECONDS - start))s cpu=$(( ${cpu% *} + ${cpu#* } ))s $(proof_kind "$file" "$task")" \
    >"$out/$name.result"
}

# Mode of a task as its configuration gives it: a bounded check states its
# depth, a proof by PDR or induction holds at any depth
proof_kind() {
  local config mode depth
  config=$(cd "$(dirname "$1")" && sby --dumpcfg "$(basename "$1")" $2 2>/dev/null)
  mode=$(awk '$1 == "mode" { print $2 }' <<<"$config")
  depth=$(awk '$1 == "depth" { print $2 }' <<<"$config")
  case $mode in
    bmc) echo "bounded to depth ${depth:-20}" ;;
    prove) echo "unbounded proof" ;;
    *) echo "mode ${mode:-unknown}" ;;
  esac
}

# The slot packer's proofs are the longest, so they start first
mapfile -t files < <(find "$root/dv/formal" -name '*.sby' | sort -r)
if [ ${#files[@]} -eq 0 ]; then
  echo "formal: no proofs found"
  exit 1
fi

names=()
for file in "${files[@]}"; do
  mapfile -t tasks < <(sby_tasks "$file")
  [ ${#tasks[@]} -gt 0 ] || tasks=("")
  for task in "${tasks[@]}"; do
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
    name=$(basename "$(dirname "$file")")${task:+_$task}
    rm -f "$out/$name.result"
    names+=("$name")
    run_task "$file" "$task" &
  done
done
wait

passed=0
failed=()
: >"$out/results.txt"
for name in "${names[@]}"; do
  read -r _ status seconds kind <"$out/$name.result" 2>/dev/null || status=ERROR
  echo "$name ${status:-ERROR} ${seconds:-} ${kind:-}" | tee -a "$out/results.txt"
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
  else
    failed+=("$name=$status")
  fi
done

if [ ${#failed[@]} -eq 0 ]; then
  echo "formal: ${#names[@]} tasks, all passed (logs in $out)"
  exit 0
fi
echo "formal: ${#names[@]} tasks, $passed passed, ${#failed[@]} failed: ${failed[*]} (logs in $out)"
exit 1
