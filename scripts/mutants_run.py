#!/usr/bin/env python3
# Mutant runner

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

from job_slots import JobSlots

COLUMNS = ["id", "file", "line", "old", "new", "test", "status"]
SKIPPED = ("equivalent", "waived")
REMOVED = "removed"
MAX_WAIVED = 2


def read_table(path):
    with open(path) as handle:
        lines = handle.read().splitlines()
    if not lines or lines[0].split("\t") != COLUMNS:
        raise ValueError(f"{path}: header is not {' '.join(COLUMNS)}")
    rows = []
    for number, line in enumerate(lines[1:], 2):
        if not line.strip():
            continue
        cells = line.split("\t")
        if len(cells) != len(COLUMNS):
            raise ValueError(f"{path}:{number}: {len(cells)} columns")
        rows.append(dict(zip(COLUMNS, cells)))
    return rows


def make_copy(root, folder, row):
    """Copy rtl/ with the fault applied and link the rest of the tree."""
    if os.path.isdir(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    for entry in os.listdir(root):
        if entry in ("rtl", "build", ".git"):
            continue
        os.symlink(os.path.join(root, entry), os.path.join(folder, entry))
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(folder, "rtl"))
    if not row:
        return ""
    path = os.path.join(folder, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return "line gone"
    indent = re.match(r"\s*", lines[number - 1]).group(0)
    lines[number - 1] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return ""


RESULT = re.compile(r"^(PASS|FAIL|XPASS|XFAIL)\s+(\S+) seed (\S+)\s+([\d.]+)s")


def run_baseline(runner_args, root, out, tests, jobs):
    """Run every named test once on the unchanged design, side by side in
    one runner call that builds each bench once. Return a map of test to
    (verdict, seconds), the seconds summed over the test's seeds."""
    command = [sys.executable, os.path.join(os.path.dirname(__file__),
                                            "run_tests.py"),
               *runner_args, "--root", root, "--out", out,
               "--jobs", str(jobs), "--timeout", "3600"]
    for test in tests:
        command += ["--only", test]
    log = os.path.join(out, "runner.log")
    os.makedirs(out, exist_ok=True)
    with open(log, "w") as handle:
        subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                       env=dict(os.environ, IMF_ROOT=root))
    results = {test: ("error", 0.0) for test in tests}
    seen = {test: [] for test in tests}
    with open(log) as handle:
        for line in handle:
            match = RESULT.match(line)
            if match and match.group(2) in seen:
                seen[match.group(2)].append((match.group(1),
                                             float(match.group(4))))
    # A seed listed xfail fails the runner no more here than alone
    for test, runs in seen.items():
        if not runs:
            continue
        ok = all(word != "FAIL" for word, _ in runs)
        results[test] = ("passed" if ok else "failed",
                         sum(seconds for _, seconds in runs))
    return results, log


def run_test(runner_args, root, out, test, timeout):
    """Run one test through the test runner. Return (verdict, detail)."""
    command = [sys.executable, os.path.join(os.path.dirname(__file__),
                                            "run_tests.py"),
               *runner_args, "--root", root, "--out", out, "--only", test,
               "--jobs", "1", "--timeout", str(timeout)]
    log = os.path.join(out, "runner.log")
    os.makedirs(out, exist_ok=True)
    with open(log, "w") as handle:
        code = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                              env=dict(os.environ, IMF_ROOT=root)).returncode
    with open(log) as handle:
        text = handle.read()
    if code == 0:
        return "passed", log
    if "wall-clock time-out" in text:
        return "timeout", log
    if "bench build failed" in text or "not in any test list" in text:
        return "error", log
    return "failed", log


def main():
    parser = argparse.ArgumentParser(description="Run the mutant table")
    parser.add_argument("--root", required=True)
    parser.add_argument("--table", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=2,
                        help="most runs at once; under make -jN they also "
                             "take make's job slots")
    parser.add_argument("--build-check", default="",
                        help="command that must pass on the patched copy")
    parser.add_argument("--only", action="append", default=[],
                        help="run these ids only")
    parser.add_argument("--update", action="store_true",
                        help="write the results into the status column")
    parser.add_argument("runner_args", nargs=argparse.REMAINDER,
                        help="after --: options and lists for run_tests.py")
    args = parser.parse_args()
    runner_args = [a for a in args.runner_args if a != "--"]
    runner_args = [a for i, a in enumerate(runner_args)
                   if a not in ("--jobs", "--timeout") and
                   (i == 0 or runner_args[i - 1] not in ("--jobs",
                                                         "--timeout"))]

    args.root = os.path.abspath(args.root)
    args.out = os.path.abspath(args.out)
    if not os.path.isfile(args.table):
        print(f"mutants: no table {args.table}; draw it with make "
              f"mutants-draw and commit it first")
        return 1
    rows = read_table(args.table)
    removed = [r for r in rows if r["status"].startswith(REMOVED)]
    rows = [r for r in rows if not r["status"].startswith(REMOVED)]
    print(f"mutants: {len(rows)} active rows, {len(removed)} removed "
          f"({', '.join(r['id'] for r in removed) or 'none'})", flush=True)
    if args.only:
        rows = [r for r in rows if r["id"] in args.only]
    waived = [r for r in rows if r["status"].startswith("waived")]
    if len(waived) > MAX_WAIVED:
        print(f"mutants: {len(waived)} rows waived, at most {MAX_WAIVED}")
        return 1
    os.makedirs(args.out, exist_ok=True)

    # Run each named test on the unchanged design first
    named = sorted({r["test"] for r in rows
                    if not r["status"].startswith(SKIPPED)})
    folder = os.path.join(args.out, "baseline")
    make_copy(args.root, os.path.join(folder, "root"), None)
    start = time.time()
    print(f"baseline: {len(named)} tests on the unchanged design", flush=True)
    baseline, log = run_baseline(runner_args, os.path.join(folder, "root"),
                                 os.path.join(folder, "run"), named,
                                 args.jobs)
    for test in named:
        verdict, seconds = baseline[test]
        print(f"baseline {test}: {verdict} in {seconds:.0f}s", flush=True)
    print(f"baseline: done in {time.time() - start:.0f}s, log {log}",
          flush=True)

    def mutate(row):
        if row["status"].startswith(SKIPPED):
            return row, row["status"].split(":")[0], ""
        verdict, seconds = baseline[row["test"]]
        if verdict != "passed":
            return row, "baseline failed", ""
        folder = os.path.join(args.out, row["id"])
        problem = make_copy(args.root, os.path.join(folder, "root"), row)
        if problem:
            return row, problem, ""
        if args.build_check:
            log = os.path.join(folder, "build_check.log")
            with open(log, "w") as handle:
                code = subprocess.run(
                    ["bash", "-c", args.build_check], stdout=handle,
                    stderr=subprocess.STDOUT,
                    env=dict(os.environ,
                             IMF_ROOT=os.path.join(folder, "root"))).returncode
            if code:
                return row, "does not build", log
        verdict, log = run_test(runner_args, os.path.join(folder, "root"),
                                os.path.join(folder, "run"), row["test"],
                                int(3 * seconds) + 120)
        status = {"passed": "survived", "failed": "killed",
                  "timeout": "timeout, not a kill",
                  "error": "does not build"}[verdict]
        shutil.rmtree(os.path.join(folder, "run", "cache"),
                      ignore_errors=True)
        return row, status, log

    # Run the mutants, the longest baselines first
    results = {}
    slots = JobSlots(args.jobs)
    order = sorted(rows, key=lambda row: -baseline.get(row["test"],
                                                        ("", 0.0))[1])
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(slots.run, mutate, row) for row in order]
        for future in concurrent.futures.as_completed(futures):
            row, status, log = future.result()
            results[row["id"]] = status
            print(f"{row['id']} {status:20s} {row['file']}:{row['line']} "
                  f"{row['test']}", flush=True)
    results = {row["id"]: results[row["id"]] for row in rows}

    # Summarize
    with open(os.path.join(args.out, "results.tsv"), "w") as handle:
        handle.write("id\tstatus\n")
        for key, status in results.items():
            handle.write(f"{key}\t{status}\n")
    if args.update:
        table = read_table(args.table)
        for row in table:
            if row["id"] in results and \
                    not row["status"].startswith(SKIPPED + (REMOVED,)):
                row["status"] = results[row["id"]]
        with open(args.table, "w") as handle:
            handle.write("\t".join(COLUMNS) + "\n")
            for row in table:
                handle.write("\t".join(row[c] for c in COLUMNS) + "\n")
    killed = sum(s == "killed" for s in results.values())
    skipped = sum(s in SKIPPED for s in results.values())
    bad = len(results) - killed - skipped
    for key, status in results.items():
        if status not in ("killed",) + SKIPPED:
            print(f"not killed: {key}: {status}")
    print(f"mutants: {killed} killed, {skipped} waived or equivalent, "
          f"{bad} not killed")
    print(f"{killed} passed, {bad} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
