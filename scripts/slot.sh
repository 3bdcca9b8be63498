#!/usr/bin/env bash
# Runs a command in one of the shared job slots of CI_SLOTS_DIR, so that the
# steps of CI started side by side keep to the core count together. Without
# CI_SLOTS_DIR the command runs at once.
[ -n "${CI_SLOTS_DIR:-}" ] || exec "$@"
while :; do
  for slot in "$CI_SLOTS_DIR"/slot.*; do
    exec {lock}>"$slot"
    if flock -n "$lock"; then
      "$@" {lock}>&-
      status=$?
      flock -u "$lock"
      exit $status
    fi
    exec {lock}>&-
  done
  sleep 1
done
