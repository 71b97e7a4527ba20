#!/usr/bin/env python3
# Formal runner

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

from job_slots import JobSlots


def describe(path):
    """Return the proof's name and its method with depth."""
    name = os.path.splitext(os.path.basename(path))[0]
    with open(path) as handle:
        text = handle.read()
    mode = re.search(r"^mode\s+(\w+)", text, re.M)
    depth = re.search(r"^depth\s+(\d+)", text, re.M)
    mode = mode.group(1) if mode else "?"
    depth = depth.group(1) if depth else "?"
    # A prove run is unbounded; its depth is that of the induction
    if mode == "prove":
        return name, f"k-induction of depth {depth}, unbounded"
    return name, f"{mode} to depth {depth}, bounded"


def run_proof(args, path, name, kind):
    """Run one job and return (name, kind, ok, report lines)."""
    log = os.path.join(args.out, f"{name}.log")
    start = time.time()

    # Run from the file's folder, where its source paths start
    with open(log, "w") as handle:
        try:
            code = subprocess.run(
                args.sby.split() + ["-f", "-d",
                                    os.path.join(args.out, name), path],
                cwd=os.path.dirname(path), stdout=handle,
                stderr=subprocess.STDOUT, timeout=args.timeout).returncode
        except subprocess.TimeoutExpired:
            code = None
    with open(log) as handle:
        lines = handle.read().splitlines()
    done = [line for line in lines if "DONE (" in line]
    ok = code == 0 and done and "DONE (PASS" in done[-1]
    if ok:
        return name, kind, True, [f"PASS   {name}  {kind}  "
                                  f"{time.time() - start:.0f}s"]
    reason = "time-out" if code is None else \
        (done[-1].split("DONE")[-1].strip() if done else f"exit {code}")
    report = [f"FAIL   {name}  {reason}, log {log}"]
    for line in lines:
        if "Assert failed" in line or "failed assertion" in line \
                or "ERROR" in line:
            report.append(f"       {line.split('] ')[-1]}")
    return name, kind, False, report


def main():
    parser = argparse.ArgumentParser(description="Run the proofs")
    parser.add_argument("sby_files", nargs="+")
    parser.add_argument("--sby", default="sby")
    parser.add_argument("--out", required=True)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--first", action="append", default=[],
                        help="start this proof before the others, for the "
                             "longest ones")
    parser.add_argument("--jobs", type=int, default=1,
                        help="most proofs at once; under make -jN they also "
                             "take make's job slots")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    # Start the proofs side by side and report each as it ends
    proofs = [(os.path.abspath(path), *describe(path))
              for path in args.sby_files]
    proofs.sort(key=lambda proof: proof[1] not in args.first)
    for _, name, kind in proofs:
        print(f"formal: {name} ({kind})", flush=True)
    passed, failed = 0, 0
    slots = JobSlots(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(slots.run, run_proof, args, *proof)
                   for proof in proofs]
        for future in concurrent.futures.as_completed(futures):
            name, kind, ok, report = future.result()
            print("\n".join(report), flush=True)
            if ok:
                passed += 1
            else:
                failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
