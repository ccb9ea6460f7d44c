#!/usr/bin/env python3
# ============================================================================
# timed.py : run one make target, log its wall and CPU time
# ============================================================================

import argparse
import os
import resource
import subprocess
import sys
import time


def cpu_of_children():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True, help="target named in the log line")
    parser.add_argument("--log", required=True, help="file the line is appended to")
    parser.add_argument("command", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    if not command:
        sys.exit("timed.py: no command")

    # CPU of every process the command waited for, threads included
    start_wall = time.monotonic()
    start_cpu = cpu_of_children()
    code = subprocess.run(command).returncode
    wall = time.monotonic() - start_wall
    cpu = cpu_of_children() - start_cpu

    line = (f"ci time: {args.name} wall {wall:.0f} s ({wall / 60:.1f} min) "
            f"cpu {cpu:.0f} s ({cpu / 60:.1f} min) exit {code}")
    print(line, flush=True)
    os.makedirs(os.path.dirname(os.path.abspath(args.log)), exist_ok=True)
    with open(args.log, "a") as handle:
        handle.write(line + "\n")
    return code


if __name__ == "__main__":
    sys.exit(main())
