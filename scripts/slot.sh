#!/usr/bin/env bash
# Run a command in a shared job slot
# Usage: slot.sh COMMAND...
# JOB_SLOTS names a folder of slot files, one a core, that every step of a run draws from.
# Without it the command runs at once.
set -u

if [ -z "${JOB_SLOTS:-}" ] || ! compgen -G "$JOB_SLOTS/slot*" >/dev/null; then
  exec "$@"
fi

# Take the first free slot and hold it until the command ends
# The lock is on a descriptor that the command inherits, so it frees itself when all exit.
while :; do
  for slot in "$JOB_SLOTS"/slot*; do
    [ -e "$slot" ] || continue
    exec 9>>"$slot"
    if flock -n 9; then
      "$@"
      exit $?
    fi
    exec 9>&-
  done
  sleep "${JOB_SLOTS_POLL:-1}"
done
