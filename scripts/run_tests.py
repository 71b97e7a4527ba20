#!/usr/bin/env python3
# Test runner

import argparse
import concurrent.futures
import glob
import os
import re
import signal
import subprocess
import sys
import time
from dataclasses import dataclass, field

from job_slots import JobSlots

RESULT_LINE = re.compile(r"^\s*TEST\s+(\S+)\s+(PASSED|FAILED)\b")
FLAGS = ("xfail", "random_init")


@dataclass
class Test:
    name: str
    seed: int
    plusargs: list = field(default_factory=list)
    xfail: bool = False
    random_init: bool = False
    unit: str = ""
    flist: str = ""
    top: str = ""
    origin: str = ""
    error: str = ""
    bench: str = ""
    init_module: str = ""

    @property
    def label(self):
        if self.bench:
            return f"{self.bench}/{self.name}"
        prefix = f"unit/{self.unit}/" if self.unit else ""
        return f"{prefix}{self.name}"

    @property
    def key(self):
        return f"{self.label}:{self.seed}"


def parse_list(path, unit="", flist="", top="", bench="", init_module=""):
    """Read `name seed [+plusargs] [xfail] [random_init]` lines."""
    tests = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#")[0].strip()
            if not line:
                continue
            words = line.split()
            origin = f"{os.path.relpath(path)}:{number}"
            test = Test(name=words[0], seed=0, unit=unit, flist=flist, top=top,
                        origin=origin, bench=bench, init_module=init_module)
            if len(words) < 2 or not words[1].isdigit():
                test.error = f"{origin}: no seed"
                tests.append(test)
                continue
            test.seed = int(words[1])
            for word in words[2:]:
                if word in FLAGS:
                    setattr(test, word, True)
                elif word == "+random_init":
                    test.random_init = True
                    test.plusargs.append(word)
                elif word.startswith("+"):
                    test.plusargs.append(word)
                else:
                    test.error = f"{origin}: unknown word '{word}'"
            tests.append(test)
    return tests


def read_bench_folder(folder):
    """Return (file list, bench file, top module) of a bench folder, which
    holds one .f and one *_tb.sv, or raise ValueError with the reason."""
    flists = sorted(glob.glob(os.path.join(folder, "*.f")))
    benches = sorted(glob.glob(os.path.join(folder, "*_tb.sv")))
    if len(flists) != 1 or len(benches) != 1:
        raise ValueError(f"expected one .f and one *_tb.sv in {folder}")
    with open(benches[0]) as handle:
        match = re.search(r"^\s*module\s+(\w+)", handle.read(), re.M)
    if not match:
        raise ValueError(f"no module in {benches[0]}")
    return flists[0], benches[0], match.group(1)


def find_units(unit_root):
    """Each folder below unit_root holds one bench: a file list, a *_tb.sv
    with the top module, and optional test lists. A folder without a list
    runs one test named after the folder on seed 1."""
    tests, problems = [], []
    for folder in sorted(glob.glob(os.path.join(unit_root, "*"))):
        if not os.path.isdir(folder):
            continue
        unit = os.path.basename(folder)
        try:
            flist, bench, top = read_bench_folder(folder)
        except ValueError as reason:
            problems.append((unit, str(reason)))
            continue
        lists = sorted(glob.glob(os.path.join(folder, "*.list")))
        for path in lists:
            tests += parse_list(path, unit=unit, flist=flist, top=top)
        if not lists:
            with open(bench) as handle:
                named = re.search(r"TEST (\w+) PASSED", handle.read())
            tests.append(Test(name=named.group(1) if named else unit, seed=1,
                              unit=unit, flist=flist, top=top, origin=folder))
    return tests, problems


INIT_MODULE = re.compile(r"^\s*//\s*random_init_module:\s*(\w+)")


def find_bench(name, folder):
    """A named bench folder holds one .f, one *_tb.sv and its test lists.
    The first line of the .f may name the module that a random_init test
    starts from random state, as `// random_init_module: NAME`."""
    if not os.path.isdir(folder):
        return [], [(name, f"no folder {folder}")]
    try:
        flist, _, top = read_bench_folder(folder)
    except ValueError as reason:
        return [], [(name, str(reason))]
    with open(flist) as handle:
        named = INIT_MODULE.match(handle.readline())
    init_module = named.group(1) if named else ""
    lists = sorted(glob.glob(os.path.join(folder, "*.list")))
    if not lists:
        return [], [(name, f"no test list in {folder}")]
    tests = []
    for path in lists:
        tests += parse_list(path, flist=flist, top=top, bench=name,
                            init_module=init_module)
    for test in tests:
        if test.random_init and not test.error and not init_module:
            test.error = (f"{test.origin}: random_init but {flist} names "
                          f"no random_init_module")
    return tests, []


def run_command(command, log_path, cwd, env, timeout):
    """Run a shell command into a log. Return (exit code or None, seconds)."""
    start = time.time()
    with open(log_path, "w") as log:
        log.write(f"# {command}\n")
        log.flush()
        process = subprocess.Popen(["bash", "-c", command], cwd=cwd, env=env,
                                   stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, time.time() - start


def judge(test, code, log_path):
    """Pass only on exit 0 with a final PASSED line for this test."""
    if code is None:
        return False, "wall-clock time-out"
    verdict = None
    with open(log_path, errors="replace") as log:
        for line in log:
            match = RESULT_LINE.match(line)
            if match:
                verdict = (match.group(1), match.group(2))
    if verdict is None:
        return False, f"no TEST line, exit {code}"
    if verdict[0] != test.name:
        return False, f"last TEST line names {verdict[0]}"
    if verdict[1] != "PASSED":
        return False, f"TEST FAILED, exit {code}"
    if code != 0:
        return False, f"PASSED line but exit {code}"
    return True, "passed"


def main():
    parser = argparse.ArgumentParser(description="Run the test lists")
    parser.add_argument("lists", nargs="*", help="top-level test lists")
    parser.add_argument("--run", required=True,
                        help="command template of a top-level test")
    parser.add_argument("--unit-run", default="",
                        help="command template of a unit bench test")
    parser.add_argument("--compile", default="",
                        help="command run once before the tests")
    parser.add_argument("--random-init", default="",
                        help="options for a test from a random start state")
    parser.add_argument("--tb-list", default="",
                        help="file list of the top-level bench")
    parser.add_argument("--units", default="",
                        help="folder of unit benches")
    parser.add_argument("--bench", action="append", default=[],
                        help="NAME=FOLDER, one more bench folder whose tests "
                             "are labelled NAME/test")
    parser.add_argument("--bench-random-init", default="",
                        help="options for a bench test from a random start "
                             "state, with {seed} and {module}")
    parser.add_argument("--check", action="append", default=[],
                        help="NAME=COMMAND, one more check counted as a test")
    parser.add_argument("--post", action="append", default=[],
                        help="UNIT=COMMAND run in the folder of a passing "
                             "unit test, which fails if it fails")
    parser.add_argument("--long", action="append", default=[],
                        help="start this test (label) before the others")
    parser.add_argument("--add-plusargs", action="append", default=[],
                        help="LABEL=PLUSARGS added to that test in this run")
    parser.add_argument("--only", action="append", default=[],
                        help="run only this test (label or label:seed)")
    parser.add_argument("--skip", action="append", default=[],
                        help="leave this test (label:seed) out of this run")
    parser.add_argument("--root", default=os.environ.get("IMF_ROOT", ""),
                        help="IMF_ROOT given to every command")
    parser.add_argument("--jobs", type=int, default=1,
                        help="most tests at once; under make -jN they also "
                             "take make's job slots")
    parser.add_argument("--timeout", type=int, default=1800,
                        help="wall-clock seconds per test")
    parser.add_argument("--cache", default="",
                        help="simulator cache folder")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    if not args.root or not os.path.isdir(args.root):
        print(f"no project root: set IMF_ROOT or --root ({args.root!r})")
        print("0 passed, 1 failed")
        return 1
    args.out = os.path.abspath(args.out)
    args.units = os.path.abspath(args.units) if args.units else ""
    env = dict(os.environ, IMF_ROOT=args.root)
    os.makedirs(os.path.join(args.out, "runs"), exist_ok=True)
    cache = args.cache or os.path.join(args.out, "cache")
    results = []

    def record(label, seed, ok, reason, seconds, xfail=False, log=""):
        results.append((label, seed, ok, reason, xfail, log))
        if ok:
            word = "XPASS" if xfail else "PASS"
        else:
            word = "XFAIL" if xfail else "FAIL"
        where = "" if ok else f"  ({reason})"
        print(f"{word:6s} {label} seed {seed}  {seconds:.1f}s{where}",
              flush=True)

    # Collect the tests
    tests = []
    for path in args.lists:
        tests += parse_list(path)
    if not args.lists and not args.only:
        record("top-level tests", "-", False, "no test list in dv/tests/", 0)
    unit_problems = []
    if args.units:
        if os.path.isdir(args.units) and args.unit_run:
            unit_tests, unit_problems = find_units(args.units)
            tests += unit_tests
        elif args.unit_run:
            unit_problems.append(("benches", f"no folder {args.units}"))
    for unit, reason in unit_problems:
        if not args.only:
            record(f"unit/{unit}", "-", False, reason, 0)
    for item in args.bench:
        name, _, folder = item.partition("=")
        if not args.unit_run:
            found, problems = [], [(name, "no --unit-run command for benches")]
        else:
            found, problems = find_bench(name, os.path.abspath(folder))
        tests += found
        for bench, reason in problems:
            if not args.only:
                record(bench, "-", False, reason, 0)
    if args.only:
        tests = [t for t in tests if t.label in args.only or t.key in args.only]
        missing = set(args.only) - {t.label for t in tests} - \
            {t.key for t in tests}
        for label in sorted(missing):
            record(label, "-", False, "not in any test list", 0)

    # Leave out the runs that another run serves
    if args.skip:
        keys = {t.key for t in tests}
        for key in args.skip:
            if key not in keys:
                record(key, "-", False, "--skip names no test", 0)
        tests = [t for t in tests if t.key not in args.skip]

    # Add the plusargs of this run
    for item in args.add_plusargs:
        label, _, words = item.partition("=")
        named = [test for test in tests if test.label == label]
        for test in named:
            test.plusargs += words.split()
        if not named and not args.only:
            record(label, "-", False, "--add-plusargs names no test", 0)

    # Check the bench inputs
    bench_error = ""
    tb_list = args.tb_list.replace("${IMF_ROOT}", args.root).replace(
        "$IMF_ROOT", args.root)
    if args.tb_list and not os.path.isfile(tb_list):
        bench_error = f"missing bench file list {tb_list}"
    for test in tests:
        if not test.error and not test.unit and not test.bench and bench_error:
            test.error = bench_error

    # Build once
    if args.compile and any(not t.unit and not t.bench and not t.error
                            for t in tests):
        print("compile: top-level bench", flush=True)
        log = os.path.join(args.out, "compile.log")
        code, seconds = run_command(args.compile, log, args.out, env,
                                    args.timeout)
        print(f"compile: {'done' if code == 0 else 'FAILED'} in "
              f"{seconds:.1f}s, log {log}", flush=True)
        if code != 0:
            for test in tests:
                if not test.unit and not test.bench and not test.error:
                    test.error = f"bench build failed, see {log}"

    posts = dict(item.split("=", 1) for item in args.post)

    def execute(test):
        folder = os.path.join(args.out, "runs",
                              test.key.replace("/", "_").replace(":", "_"))
        os.makedirs(folder, exist_ok=True)
        log = os.path.join(folder, "run.log")
        if test.error:
            return test, False, test.error, 0.0, log
        template = args.unit_run if test.unit or test.bench else args.run
        init = ""
        if test.random_init and test.bench:
            if not args.bench_random_init:
                return test, False, "no --bench-random-init template", 0.0, log
            init = args.bench_random_init.format(seed=test.seed,
                                                 module=test.init_module)
        elif test.random_init:
            init = args.random_init.format(seed=test.seed)
        command = template.format(name=test.name, seed=test.seed,
                                  seed1=test.seed + 1, dir=folder,
                                  cache=cache, init=init,
                                  plusargs=" ".join(test.plusargs),
                                  flist=test.flist, top=test.top)
        code, seconds = run_command(command, log, folder, env, args.timeout)
        ok, reason = judge(test, code, log)
        post = posts.get(test.unit) if test.unit else None
        if ok and post:
            post_log = os.path.join(folder, "post.log")
            code, more = run_command(post, post_log, folder, env, args.timeout)
            seconds += more
            if code != 0:
                ok, reason = False, f"post-check failed, see {post_log}"
        return test, ok, reason, seconds, log

    # Start the tests named by --long first, so that they do not end the
    # run alone. Without a prebuilt bench, run one test of each bench before
    # the bench's others, so that they reuse its build.
    def is_long(test):
        return test.label in args.long

    def bench_of(test):
        return test.unit or test.bench or "top"

    first = {}
    for test in sorted(tests, key=is_long):
        bench = bench_of(test)
        if bench not in first and not test.error and \
                not (args.compile and bench == "top"):
            first[bench] = test
    chosen = {id(test) for test in first.values()}
    waiting = {}
    for test in sorted(tests, key=lambda test: not is_long(test)):
        if id(test) not in chosen:
            waiting.setdefault(bench_of(test), []).append(test)
    slots = JobSlots(args.jobs)
    print(f"tests: {len(tests)} runs on at most {args.jobs} jobs"
          f"{', sharing make job slots' if slots.shared else ''}", flush=True)
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        pending = {pool.submit(slots.run, execute, test)
                   for test in first.values()}
        for bench in [bench for bench in waiting if bench not in first]:
            pending |= {pool.submit(slots.run, execute, test)
                        for test in waiting.pop(bench)}
        while pending:
            done, pending = concurrent.futures.wait(
                pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                test, ok, reason, seconds, log = future.result()
                record(test.label, test.seed, ok, reason, seconds,
                       test.xfail, log)
                if id(test) in chosen:
                    pending |= {pool.submit(slots.run, execute, later)
                                for later in waiting.pop(bench_of(test), [])}

    # Run the extra checks
    for check in args.check:
        name, _, command = check.partition("=")
        log = os.path.join(args.out, f"check_{name}.log")
        code, seconds = run_command(command, log, args.out, env, args.timeout)
        reason = "passed" if code == 0 else f"exit {code}, see {log}"
        record(f"check/{name}", "-", code == 0, reason, seconds)

    # Summarize
    passed = [r for r in results if r[2]]
    failed = [r for r in results if not r[2] and not r[4]]
    known = [r for r in results if not r[2] and r[4]]
    xpass = [r for r in results if r[2] and r[4]]
    print("")
    for label, seed, _, reason, _, log in failed:
        print(f"failed: {label} seed {seed}: {reason}"
              f"{'  log ' + log if log else ''}")
    for label, seed, _, reason, _, _ in known:
        print(f"known issue (xfail): {label} seed {seed}: {reason}")
    for label, seed, *_ in xpass:
        print(f"XPASS: {label} seed {seed} passed although listed xfail")
    if not results:
        print("no test ran")
        failed.append(("none", "-", False, "no test ran", False, ""))
    if known:
        print(f"{len(known)} known issues")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
