#!/usr/bin/env python3
"""Build and run the testbenches under dv/tb and print a pass/fail summary."""

import argparse
import collections
import concurrent.futures
import os
import pathlib
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BENCHES = ROOT / "dv" / "tb"
BUILD = ROOT / "build"
COVERAGE = False
KNOWN = ROOT / "dv" / "known_issues.txt"

VERILATOR_FLAGS = [
    "--binary", "--assert", "--timing",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-TIMESCALEMOD",
    "-O2", "--output-split", "20000",
    "-CFLAGS", "-O1",
]
# coverage counters make the top benches' C++ far larger, so their functions are
# split as well as their files, and the run-once code (the counters' set-up among
# it) is compiled without optimisation; its compile took about half of the top
# benches' coverage build
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "--output-split-cfuncs", "2000",
                  "-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_SLOW=-O0",
                  "-MAKEFLAGS", "OPT_GLOBAL=-O1"]
# under --coverage, --jobs bounds compile jobs and simulations together
SLOTS = None


def read_tests(bench, long=False):
    """The bench's CI tests, and with long its tests_long lines too."""
    tests = []
    lines = (BENCHES / bench / "tests").read_text().splitlines()
    extra = BENCHES / bench / "tests_long"
    if long and extra.exists():
        lines += extra.read_text().splitlines()
    for line in lines:
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split()
        if len(fields) < 2:
            raise SystemExit(f"{bench}/tests: cannot parse line: {line}")
        tests.append((fields[0], int(fields[1]), fields[2:]))
    return tests


def budget(plusargs):
    """The test's clock budget, to start the longest tests first."""
    for arg in plusargs:
        if arg.startswith("+budget="):
            return int(arg.split("=", 1)[1])
    return 0


def read_known():
    known = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


# the top benches compile far more C++ than the unit benches and end up on
# the critical path, so they get more compile jobs
HEAVY_BENCHES = ("zk_demod", "zk_demod_small")


def build(bench, jobs=2):
    out = BUILD / bench
    out.mkdir(parents=True, exist_ok=True)
    top_file = BENCHES / bench / "top"
    top = top_file.read_text().strip() if top_file.exists() else f"tb_{bench}"
    cmd = ["verilator", *VERILATOR_FLAGS, "-j", str(jobs), "--top-module", top,
           "--Mdir", str(out / "obj"), "-o", f"../sim_{bench}",
           "-f", str(BENCHES / bench / "bench.f")]
    extra = BENCHES / bench / "verilator.flags"
    if extra.exists():
        cmd += extra.read_text().split()
    log = out / "build.log"
    held = take_slots(jobs)
    start = time.time()
    try:
        with log.open("w") as fh:
            rc = subprocess.run(cmd, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT).returncode
            fh.write(f"\nbuild time {time.time() - start:.0f} s\n")
    finally:
        give_slots(held)
    return rc == 0, log


class Slots:
    """Job slots taken in arrival order, several at once, so a build that needs more
    than one is neither starved by tests nor left holding part of its share."""

    def __init__(self, total):
        self.total = total
        self.free = total
        self.queue = collections.deque()
        self.cond = threading.Condition()

    def take(self, count):
        count = min(count, self.total)
        with self.cond:
            ticket = object()
            self.queue.append(ticket)
            while self.queue[0] is not ticket or self.free < count:
                self.cond.wait()
            self.queue.popleft()
            self.free -= count
            self.cond.notify_all()
        return count

    def give(self, count):
        with self.cond:
            self.free += count
            self.cond.notify_all()


def take_slots(count):
    return SLOTS.take(count) if SLOTS is not None else 0


def give_slots(count):
    if count:
        SLOTS.give(count)


def run_one(bench, name, seed, plusargs, timeout, reset_seed=None):
    held = take_slots(1)
    try:
        return run_test(bench, name, seed, plusargs, timeout, reset_seed)
    finally:
        give_slots(held)


def run_test(bench, name, seed, plusargs, timeout, reset_seed=None):
    work = BUILD / bench / name
    if reset_seed is not None:
        work = work / f"reset{reset_seed}"
    work.mkdir(parents=True, exist_ok=True)
    log = work / "sim.log"
    gen = BENCHES / bench / "gen.py"
    start = time.time()
    with log.open("w") as fh:
        if gen.exists():
            rc = subprocess.run([sys.executable, str(gen), "--test", name, "--out", str(work)],
                                cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT,
                                timeout=timeout).returncode
            if rc != 0:
                fh.write(f"\ngenerator exited {rc}\n")
                return False, log, time.time() - start
        # the reset seed changes only the random initial state, never the stimulus
        cmd = [str(BUILD / bench / f"sim_{bench}"),
               f"+verilator+seed+{seed if reset_seed is None else reset_seed}",
               "+verilator+rand+reset+2", f"+seed={seed}", *plusargs]
        if COVERAGE:
            cmd.append(f"+verilator+coverage+file+{work / 'coverage.dat'}")
        try:
            rc = subprocess.run(cmd, cwd=work, stdout=fh, stderr=subprocess.STDOUT,
                                timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            fh.write(f"\nwall-clock time-out after {timeout} s\n")
            return False, log, time.time() - start
    text = log.read_text(errors="replace")
    passed = rc == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    return passed, log, time.time() - start


MODEL_TESTS = ROOT / "dv" / "model" / "tests"


def run_model_test(script, timeout):
    work = BUILD / "model" / script.stem
    work.mkdir(parents=True, exist_ok=True)
    log = work / "run.log"
    start = time.time()
    with log.open("w") as fh:
        try:
            rc = subprocess.run([sys.executable, str(script), "--out", str(work)], cwd=ROOT,
                                stdout=fh, stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            fh.write(f"\nwall-clock time-out after {timeout} s\n")
            return False, log, time.time() - start
    text = log.read_text(errors="replace")
    return rc == 0 and "TEST PASSED" in text, log, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("select", nargs="*", help="bench or bench:test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1500)
    parser.add_argument("--long", action="store_true",
                        help="also run each bench's tests_long lines")
    parser.add_argument("--coverage", action="store_true",
                        help="build under build/cov with line and user coverage, one coverage.dat per test")
    parser.add_argument("--reset-seed", type=int, action="append", metavar="N",
                        help="run each test with this seed of the random initial state, stimulus "
                             "unchanged; may be given more than once")
    args = parser.parse_args()
    global BUILD, COVERAGE, SLOTS
    if args.coverage:
        BUILD = ROOT / "build" / "cov"
        COVERAGE = True
        at = VERILATOR_FLAGS.index("-CFLAGS")
        del VERILATOR_FLAGS[at:at + 2]
        VERILATOR_FLAGS.extend(COVERAGE_FLAGS)
        SLOTS = Slots(max(1, args.jobs))
    reset_seeds = args.reset_seed or [None]

    benches = sorted(p.name for p in BENCHES.iterdir() if (p / "tests").exists())
    model_scripts = sorted(MODEL_TESTS.glob("test_*.py")) if MODEL_TESTS.exists() else []
    wanted = {}
    run_model = not args.select and not args.coverage
    for item in args.select or benches:
        bench, _, test = item.partition(":")
        if bench == "model":
            run_model = True
            continue
        if bench not in benches:
            raise SystemExit(f"no bench {bench}")
        wanted.setdefault(bench, set())
        if test:
            wanted[bench].add(test)

    known = read_known()
    results = {}
    heavy = max(2, args.jobs // 2)
    if args.coverage:
        # one build at a time on at most two slots and never on all of them, so the
        # tests of the benches already built run beside the later builds
        heavy = max(1, min(2, args.jobs - 1))
    order = sorted(wanted, key=lambda b: b not in HEAVY_BENCHES)
    jobs = []
    # a bench's tests start as soon as its own build is done, the longest
    # budgets first, so the unit benches run while the top benches compile
    build_workers = 1 if args.coverage else max(1, args.jobs // 2)
    with concurrent.futures.ThreadPoolExecutor(max_workers=build_workers) as builds, \
            concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        if run_model:
            for script in model_scripts:
                full = f"model:{script.stem}"
                jobs.append((full, pool.submit(run_model_test, script, args.timeout)))
        unit_jobs = heavy if args.coverage else 2
        pending = {builds.submit(build, b, heavy if b in HEAVY_BENCHES else unit_jobs): b
                   for b in order}
        for done in concurrent.futures.as_completed(pending):
            bench = pending[done]
            ok, log = done.result()
            only = wanted[bench]
            selected = [t for t in read_tests(bench, args.long or bool(only))
                        if not only or t[0] in only]
            for name, seed, plusargs in sorted(selected, key=lambda t: -budget(t[2])):
                for reset_seed in reset_seeds:
                    full = f"{bench}:{name}"
                    if reset_seed is not None:
                        full += f"@reset{reset_seed}"
                    if not ok:
                        results[full] = (False, log, 0.0)
                        continue
                    jobs.append((full, pool.submit(run_one, bench, name, seed, plusargs,
                                                   args.timeout, reset_seed)))
        for full, future in jobs:
            results[full] = future.result()

    passed = failed = 0
    for full in sorted(results):
        ok, log, seconds = results[full]
        test = full.split("@")[0]
        if test in known:
            state = "known issue, passes now" if ok else "known issue, fails"
            print(f"{state:26s} {full}  ({known[test]})")
            continue
        print(f"{'PASS' if ok else 'FAIL':26s} {full}  {seconds:6.1f} s  {log.relative_to(ROOT)}")
        passed += ok
        failed += not ok
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
