#!/usr/bin/env bash
# Runs a command in SLOT_COUNT (default one) of the shared job slots of
# CI_SLOTS_DIR, so that commands started side by side keep to the core count
# together. Without CI_SLOTS_DIR the command runs at once.
[ -n "${CI_SLOTS_DIR:-}" ] || exec "$@"
slots=("$CI_SLOTS_DIR"/slot.*)
need=${SLOT_COUNT:-1}
[ "$need" -le ${#slots[@]} ] || need=${#slots[@]}
held=()

# A command that needs several slots gathers them under a gate, so that two
# such commands never each hold a part of what the other waits for. While
# the gate is held, commands that need one slot leave the freed slots to it.
exec {gate}>"$CI_SLOTS_DIR/gate"
[ "$need" -eq 1 ] || flock "$gate"
while [ ${#held[@]} -lt "$need" ]; do
  if [ "$need" -eq 1 ]; then
    if ! flock -s -n "$gate"; then
      sleep 1
      continue
    fi
    flock -u "$gate"
  fi
  for slot in "${slots[@]}"; do
    exec {lock}>"$slot"
    if flock -n "$lock"; then
      held+=("$lock")
      [ ${#held[@]} -lt "$need" ] || break
    else
      exec {lock}>&-
    fi
  done
  [ ${#held[@]} -ge "$need" ] || sleep 1
done
exec {gate}>&-

# The command gets none of the lock descriptors, so that a process it leaves
# behind cannot keep a slot
(
  for lock in "${held[@]}"; do
    exec {lock}>&-
  done
  exec "$@"
)
