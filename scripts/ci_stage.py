#!/usr/bin/env python3
# CI stage runner and summary

import argparse
import json
import os
import re
import resource
import subprocess
import sys
import time

SUMMARY = re.compile(r"^(?:\S+: )?(\d+) passed, (\d+) failed\b")


def clock():
    return time.strftime("%H:%M:%S")


def run_stage(args):
    """Run one stage, print its lines with the stage name in front, keep
    the whole output in a log and write the stage's times and result."""
    os.makedirs(args.out, exist_ok=True)
    log_path = os.path.join(args.out, f"{args.name}.log")
    print(f"{args.name}: started at {clock()}", flush=True)
    start = time.time()
    before = resource.getrusage(resource.RUSAGE_CHILDREN)
    counts = None
    with open(log_path, "w") as log:
        process = subprocess.Popen(["bash", "-c", args.command],
                                   stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, text=True,
                                   errors="replace")
        for line in process.stdout:
            log.write(line)
            log.flush()
            print(f"{args.name}: {line}", end="", flush=True)
            match = SUMMARY.match(line.strip())
            if match:
                counts = (int(match.group(1)), int(match.group(2)))
        code = process.wait()
    after = resource.getrusage(resource.RUSAGE_CHILDREN)
    seconds = time.time() - start
    cpu = (after.ru_utime - before.ru_utime) + (after.ru_stime - before.ru_stime)

    # A stage that printed no count, or failed with none failed, counts once
    if counts is None:
        counts = (0, 1) if code else (1, 0)
    elif code and counts[1] == 0:
        counts = (counts[0], 1)
    result = {"name": args.name, "exit": code, "seconds": round(seconds, 1),
              "cpu_seconds": round(cpu, 1), "passed": counts[0],
              "failed": counts[1], "start": start}
    with open(os.path.join(args.out, f"{args.name}.json"), "w") as handle:
        json.dump(result, handle)
    word = "passed" if code == 0 else f"FAILED (exit {code})"
    print(f"{args.name}: {word} at {clock()} after {seconds / 60:.1f} min, "
          f"{cpu / 60:.1f} CPU min", flush=True)
    return code


def summarize(args):
    """Print each stage's times and the counts of all stages together."""
    passed, failed, status = 0, 0, 0
    rows = []
    for name in args.stages:
        path = os.path.join(args.out, f"{name}.json")
        if not os.path.isfile(path):
            rows.append(f"  {name:16s} did not run")
            failed += 1
            status = 1
            continue
        with open(path) as handle:
            result = json.load(handle)
        passed += result["passed"]
        failed += result["failed"]
        if result["exit"]:
            status = 1
        rows.append(f"  {name:16s} {'ok' if result['exit'] == 0 else 'FAILED':7s}"
                    f"{result['seconds'] / 60:6.1f} min  "
                    f"{result['cpu_seconds'] / 60:6.1f} CPU min  "
                    f"{result['passed']} passed, {result['failed']} failed")
    print("stages:")
    print("\n".join(rows))
    print(f"ci: {passed} passed, {failed} failed")
    return status


def main():
    parser = argparse.ArgumentParser(description="Run or summarize CI stages")
    parser.add_argument("--out", required=True, help="folder of stage logs")
    parser.add_argument("--name", help="stage to run")
    parser.add_argument("--command", help="shell command of the stage")
    parser.add_argument("--summary", nargs="+", dest="stages",
                        help="stages to summarize")
    args = parser.parse_args()
    if args.stages:
        return summarize(args)
    if not args.name or not args.command:
        parser.error("give --name and --command, or --summary")
    return run_stage(args)


if __name__ == "__main__":
    sys.exit(main())
