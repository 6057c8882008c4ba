#!/usr/bin/env python3
"""Run a command and write its wall time and CPU time, both in seconds, to a file."""

import resource
import subprocess
import sys
import time


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: timed.py <times file> <command> [arguments]")
    times, command = sys.argv[1], sys.argv[2:]
    start = time.time()
    status = subprocess.run(command).returncode

    # user and system time of every process the command waited for
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    with open(times, "w") as handle:
        handle.write(f"{time.time() - start:.0f} {usage.ru_utime + usage.ru_stime:.0f}\n")
    return 128 - status if status < 0 else status


if __name__ == "__main__":
    sys.exit(main())
