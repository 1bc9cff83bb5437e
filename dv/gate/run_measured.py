#!/usr/bin/env python3
# ============================================================================
# run_measured.py
# Command run with its time and peak memory
# ============================================================================

"""Runs a command with its output in a log, then prints the wall time and the
peak resident memory of its largest process. Exits with the command's code."""

import argparse
import resource
import subprocess
import sys
import time


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--log", required=True)
    parser.add_argument("--name", required=True, help="prefix of the printed line")
    parser.add_argument("command", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    if not command:
        sys.exit("run_measured: no command")

    start = time.monotonic()
    with open(args.log, "w") as log:
        code = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT)
    elapsed = time.monotonic() - start

    # Linux gives ru_maxrss in kilobytes
    peak = resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 1024.0
    print("%s: %.0f s, peak memory %.0f MB, exit %d" % (args.name, elapsed, peak, code))
    return code


if __name__ == "__main__":
    sys.exit(main())
