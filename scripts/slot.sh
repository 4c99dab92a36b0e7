#!/usr/bin/env bash
# Run a command in shared job slots
# Usage: slot.sh [-n COUNT] COMMAND...
# JOB_SLOTS names a folder of slot files, one a core, that every step of a run draws from.
# Without it the command runs at once. A command that takes several gigabytes asks for two.
set -u

count=1
if [ "${1:-}" = "-n" ]; then
  count=$2
  shift 2
fi
if [ -z "${JOB_SLOTS:-}" ] || ! compgen -G "$JOB_SLOTS/slot*" >/dev/null; then
  exec "$@"
fi

slots=("$JOB_SLOTS"/slot*)
[ "$count" -le "${#slots[@]}" ] || count=${#slots[@]}

# Take free slots one by one and hold them until the command ends
# Each lock is on a descriptor that the command inherits, so it frees itself when all exit.
held=0
while [ "$held" -lt "$count" ]; do
  for slot in "${slots[@]}"; do
    exec {lock}>>"$slot"
    if flock -n "$lock"; then
      held=$((held + 1))
      [ "$held" -lt "$count" ] || break
    else
      exec {lock}>&-
    fi
  done
  [ "$held" -ge "$count" ] || sleep "${JOB_SLOTS_POLL:-1}"
done

# Wait for free memory too, less what large jobs have reserved
# A job started on a machine short of memory slows every other job by paging, far past its limit.
python3 "$(dirname "$0")/memory_room.py" --slots "$count" || echo "slot: no memory check" >&2
"$@"
