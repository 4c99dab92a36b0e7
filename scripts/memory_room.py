#!/usr/bin/env python3
# Free-memory admission for the jobs of a run

import argparse
import os
import sys
import time
from pathlib import Path


def setting(name, default):
    try:
        return max(0.0, float(os.environ.get(name, default)))
    except ValueError:
        return float(default)


# Memory a job slot needs before its job starts
SLOT_KIB = int(setting("JOB_SLOT_GB", "3") * (1 << 20))

# Longest wait for memory; a job then starts anyway, so that a wrong reservation cannot stop a run
WAIT_LIMIT = setting("JOB_MEMORY_WAIT", "1800")


def folder():
    """The run's shared folder of slots and reservations, if any."""
    name = os.environ.get("JOB_MEMORY") or os.environ.get("JOB_SLOTS") or ""
    return Path(name) if name and Path(name).is_dir() else None


def meminfo(field):
    with open("/proc/meminfo") as handle:
        for line in handle:
            if line.startswith(field + ":"):
                return int(line.split()[1])
    raise RuntimeError(f"no {field} in /proc/meminfo")


def resident_kib(pid):
    try:
        with open(f"/proc/{pid}/status") as handle:
            for line in handle:
                if line.startswith("VmRSS:"):
                    return int(line.split()[1])
    except OSError:
        return None
    return 0


# Sum a process and its children, because a wrapper script runs the real program as a child
def tree_kib(pid):
    total = resident_kib(pid)
    if total is None:
        return None
    try:
        with open(f"/proc/{pid}/task/{pid}/children") as handle:
            children = handle.read().split()
    except OSError:
        children = []
    for child in children:
        total += tree_kib(int(child)) or 0
    return total


def alive(pid):
    try:
        os.kill(pid, 0)
    except ProcessLookupError:
        return False
    except PermissionError:
        return True
    return True


# Sum what the reservations still hold back: all of it before their process starts, then what
# the process has not yet taken. A reservation of a process that has ended holds nothing.
def reserved_kib(shared, own=None):
    total = 0
    for path in shared.glob("reserve.*"):
        if path.name == own:
            continue
        try:
            owner = int(path.name.split(".")[1])
            kib, pid = path.read_text().split()
            kib = int(kib)
        except (OSError, ValueError, IndexError):
            continue
        if not alive(owner):
            continue
        if pid == "-":
            total += kib
            continue
        resident = tree_kib(int(pid))
        if resident is not None:
            total += max(0, kib - resident)
    return total


# Take a machine without the figures as one with room, so that the check never stops a run
def has_room(shared, kib, own=None):
    try:
        total = meminfo("MemTotal")
        need = min(kib, max(total // 2, total - 2 * SLOT_KIB))
        return meminfo("MemAvailable") - reserved_kib(shared, own) >= need
    except (OSError, RuntimeError, ValueError):
        return True


def wait_for_room(kib, what, poll=1.0, own=None):
    """Wait until the free memory, less the reservations, holds kib KiB."""
    shared = folder()
    if shared is None:
        return
    start = time.monotonic()
    told = False
    while not has_room(shared, kib, own):
        if time.monotonic() - start > WAIT_LIMIT:
            print(f"memory: {what} starts after {WAIT_LIMIT:.0f} s without room", file=sys.stderr,
                  flush=True)
            return
        if not told:
            print(f"memory: {what} waits for {kib >> 20} GB", file=sys.stderr, flush=True)
            told = True
        time.sleep(poll)


class Reservation:
    """Memory held back for one large job, from before it starts until it ends."""

    count = 0

    def __init__(self, kib):
        shared = folder()
        Reservation.count += 1
        self.kib = kib
        self.path = shared / f"reserve.{os.getpid()}.{Reservation.count}" if shared else None
        self.write("-")

    # Replace the file whole, so that no reader sees it half written
    def write(self, pid):
        if not self.path:
            return
        draft = self.path.with_name("." + self.path.name)
        draft.write_text(f"{self.kib} {pid}\n")
        os.replace(draft, self.path)

    # Wait for the room this reservation needs, not counting itself
    def wait(self, what):
        if self.path:
            wait_for_room(self.kib, what, own=self.path.name)

    def started(self, pid):
        self.write(pid)

    def close(self):
        if self.path:
            self.path.unlink(missing_ok=True)


def main():
    parser = argparse.ArgumentParser(description="Wait for free memory for a job's slots")
    parser.add_argument("--slots", type=int, default=1)
    args = parser.parse_args()
    plural = "s" if args.slots != 1 else ""
    wait_for_room(args.slots * SLOT_KIB, f"a job of {args.slots} slot{plural}")


if __name__ == "__main__":
    main()
