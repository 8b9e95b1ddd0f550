#!/usr/bin/env python3
"""Build and run the unit and top-level testbenches with Verilator."""

import argparse
import os
import pathlib
import queue
import re
import subprocess
import sys
import threading
import time

TOP_BENCH = "two_engine"
TOP_BENCH_LIST = "dv/top/common/bench.f"
KNOWN_ISSUES = pathlib.Path("dv/known_issues.txt")
# Compile the generated C++ at -O1 instead of Verilator's default -Os. The
# two-engine model compiles many times faster and the benches run as fast.
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal",
    "--x-assign", "unique", "--x-initial", "unique",
    "-MAKEFLAGS", "OPT_FAST=-O1 OPT_GLOBAL=-O1",
]
# Two-engine tests whose CI forms run longest start first, so they do not end the run alone
TOP_FIRST = ["throughput", "sack_recovery", "sack_pools", "sack_random"]
# Each two-engine test folder gives the cycle budget of its full form in this file
BUDGET_FILE = "budget"
SUMMARY = re.compile(r"\b\d+ passed, 0 failed\s*$", re.MULTILINE)
# Verilator's closing line splits the build time into elaboration, conversion and C++ build
BUILD_TIMES = re.compile(r"Walltime ([\d.]+) s \(elab=([\d.]+), cvt=([\d.]+), bld=([\d.]+)\)")
PRINT_LOCK = threading.Lock()


def report(text):
    with PRINT_LOCK:
        print(text, flush=True)


def find_benches(names):
    """Return {name: folder} of the unit benches and of the two-engine tests."""
    units, tops = {}, {}
    for kind, pattern in ((units, "dv/unit/*/files.f"), (tops, "dv/top/*/files.f")):
        for files in sorted(pathlib.Path(".").glob(pattern)):
            name = files.parent.name
            if name in units or name in tops:
                sys.exit(f"error: two benches named {name}")
            kind[name] = files.parent
    if names:
        missing = [name for name in names if name not in units and name not in tops]
        if missing:
            sys.exit(f"error: no bench named {' '.join(missing)}")
        units = {name: folder for name, folder in units.items() if name in names}
        tops = {name: folder for name, folder in tops.items() if name in names}
    return units, tops


def top_build_options(tops):
    """Check that every two-engine test asks for the same build, and return it."""
    options = None
    for name, folder in tops.items():
        lines = [line.strip() for line in (folder / "files.f").read_text().splitlines()]
        lines = [line for line in lines if line and not line.startswith("//")]
        test = [line for line in lines if line.startswith("+define+TB_TEST=")]
        if test != [f"+define+TB_TEST=test_{name}"]:
            sys.exit(f"error: {folder}/files.f must define TB_TEST=test_{name} once")
        # Older folders also name a top module, which the shared bench no longer takes
        rest = [line for line in lines
                if not line.startswith(("+define+TB_TEST=", "+define+TB_TOP="))]
        if options is None:
            options, first = rest, name
        elif rest != options:
            sys.exit(f"error: {folder}/files.f differs from that of {first} beyond TB_TEST; "
                     "every two-engine test shares one build, so put build options in "
                     f"{TOP_BENCH_LIST}")
    return options


def full_budgets(tops):
    """Return {name: cycles} of the full forms, from each folder's budget file."""
    budgets, faults = {}, []
    for name, folder in tops.items():
        path = folder / BUDGET_FILE
        lines = []
        if path.exists():
            lines = [line.strip() for line in path.read_text().splitlines()]
            lines = [line for line in lines if line and not line.startswith("#")]
        if len(lines) != 1 or not re.fullmatch(r"[1-9]\d*", lines[0]):
            faults.append(f"{path} must hold one cycle count")
        else:
            budgets[name] = int(lines[0])
    if faults:
        sys.exit("error: " + "; ".join(faults))
    return budgets


def read_known_issues():
    known = {}
    if KNOWN_ISSUES.exists():
        for line in KNOWN_ISSUES.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def run_logged(command, log, timeout, env=None):
    with open(log, "w") as out:
        try:
            return subprocess.run(command, stdout=out, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=timeout,
                                  env=env).returncode
        except subprocess.TimeoutExpired:
            out.write(f"\nerror: timed out after {timeout} s\n")
            return None


def simulate(name, folder, work, model, plusargs, args):
    """Run a built model and the bench's own check; return (status, detail)."""
    sim = [str(model), "+verilator+rand+reset+2", f"+verilator+seed+{args.seed}", *plusargs]
    env = dict(os.environ, BENCH_BUILD=str(work))
    code = run_logged(sim, work / "sim.log", args.timeout, env)
    if code is None:
        return "timeout", work / "sim.log"
    text = (work / "sim.log").read_text(errors="replace")
    if code != 0 or "%Error" in text:
        return "fail", work / "sim.log"
    if not SUMMARY.search(text):
        return "fail", "no 'N passed, 0 failed' summary in " + str(work / "sim.log")

    # Run the bench's own post-simulation check
    post = folder / "post.sh"
    if post.exists():
        with open(work / "post.log", "w") as out:
            code = subprocess.run(["bash", str(post), str(work)], stdout=out,
                                  stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                  env=env).returncode
        if code != 0:
            return "fail", work / "post.log"
    return "pass", None


def build(top, options, work, build_jobs, args):
    """Build one Verilator model; return its path, or None after writing build.log."""
    work.mkdir(parents=True, exist_ok=True)
    command = ["verilator", *VERILATOR_FLAGS, "--build-jobs", str(build_jobs), *options,
               "--top-module", top, "-Mdir", str(work / "obj_dir"), "-o", top]
    code = run_logged(command, work / "build.log", args.build_timeout)
    return work / "obj_dir" / top if code == 0 else None


def build_split(work):
    """Return the front-end and C++ shares of the last build, or nothing when it was skipped."""
    found = BUILD_TIMES.search((work / "build.log").read_text(errors="replace"))
    if not found:
        return ""
    _, elaborate, convert, compile_cpp = (float(value) for value in found.groups())
    # An up-to-date model converts nothing
    if elaborate + convert == 0:
        return ""
    return f"; Verilator front end {elaborate + convert:.0f} s, C++ compile {compile_cpp:.0f} s"


def fresh_work(name, args):
    work = pathlib.Path(args.build) / name
    work.mkdir(parents=True, exist_ok=True)
    for stale in ("status", "sim.log", "post.log", "frames.txt"):
        (work / stale).unlink(missing_ok=True)
    return work


def run_unit(name, folder, args):
    """Build and run one unit bench; return (status, detail)."""
    work = fresh_work(name, args)
    start = time.monotonic()
    report(f"start  {name}")
    model = build(f"tb_{name}", ["-f", str(folder / "files.f")], work, args.build_jobs, args)
    if model is None:
        return "build-error", work / "build.log", time.monotonic() - start
    status, detail = simulate(name, folder, work, model, [], args)
    return status, detail, time.monotonic() - start


def run_top(name, folder, model, args):
    """Run one two-engine test on the shared model; return (status, detail)."""
    work = fresh_work(name, args)
    start = time.monotonic()
    report(f"start  {name}")
    if model is None:
        return "build-error", pathlib.Path(args.build) / TOP_BENCH / "build.log", 0.0
    plusargs = [f"+test={name}", *args.plusarg] + ([] if args.full else ["+ci"])
    # Give the full form its own budget. A run given plusargs may change the test's size, such as
    # the recovery sample, so it keeps the bench's budget or the one it names.
    if args.full and not args.plusarg:
        plusargs.append(f"+cycle_limit={args.budgets[name]}")
    status, detail = simulate(name, folder, work, model, plusargs, args)
    return status, detail, time.monotonic() - start


class Scheduler:
    """Run jobs on a fixed number of workers, two-engine tests first once they can start."""

    def __init__(self, workers):
        self.ready = queue.PriorityQueue()
        self.lock = threading.Lock()
        self.pending = 0
        self.order = 0
        self.done = threading.Event()
        self.threads = [threading.Thread(target=self.work, daemon=True) for _ in range(workers)]

    def add(self, priority, job):
        with self.lock:
            self.pending += 1
            self.order += 1
            self.ready.put((priority, self.order, job))

    def work(self):
        while True:
            _, _, job = self.ready.get()
            if job is None:
                return
            job()
            with self.lock:
                self.pending -= 1
                if self.pending == 0:
                    self.done.set()

    def run(self):
        if self.pending == 0:
            return
        for thread in self.threads:
            thread.start()
        self.done.wait()
        for _ in self.threads:
            self.ready.put((0, 0, None))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("tests", nargs="*", help="bench names (default: all)")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--seed", default=os.environ.get("SEED", "1"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--top-build-jobs", type=int, default=None,
                        help="compile jobs of the two-engine build (default: --build-jobs)")
    parser.add_argument("--timeout", type=int, default=900, help="seconds per simulation")
    parser.add_argument("--full", action="store_true",
                        help="run the two-engine tests in their full form instead of with +ci")
    parser.add_argument("--plusarg", action="append", default=[],
                        help="extra plusarg for every two-engine test, such as +recovery_sample")
    parser.add_argument("--build-timeout", type=int, default=3600, help="seconds per build")
    parser.add_argument("--top-option", action="append", default=[],
                        help="extra option of the two-engine build, such as +define+TB_ONLY "
                             "with +define+TB_WITH_SACK for a development build of one test file")
    args = parser.parse_args()

    units, tops = find_benches(args.tests)
    if not units and not tops:
        print("error: no testbench found")
        print("0 passed, 0 failed")
        return 1
    options = top_build_options(tops) + args.top_option if tops else None
    args.budgets = full_budgets(tops) if args.full else {}
    known = read_known_issues()
    form = "full" if args.full else "CI"
    print(f"running {len(units)} unit benches and {len(tops)} two-engine tests ({form} form) on "
          f"one build, {args.jobs} at a time, seed {args.seed}", flush=True)

    passed, failed, known_failed = [], [], []

    def record(name, status, detail, seconds):
        (pathlib.Path(args.build) / name / "status").write_text(status + "\n")
        took = f"{seconds:.0f} s"
        with PRINT_LOCK:
            if status == "pass":
                passed.append(name)
                note = "  (known issue now passes, remove it from the list)" if name in known else ""
                print(f"PASS   {name} ({took}){note}", flush=True)
            elif name in known and status == "fail":
                # Only a test that built, ran and failed its checks is excused
                known_failed.append(name)
                print(f"KNOWN  {name}: {status}, {known[name]} ({detail}, {took})", flush=True)
            else:
                failed.append(name)
                lines = [f"FAIL   {name}: {status} ({detail}, {took})"]
                if isinstance(detail, pathlib.Path) and detail.exists():
                    lines += [f"       {line}"
                              for line in detail.read_text(errors="replace").splitlines()[-15:]]
                print("\n".join(lines), flush=True)

    scheduler = Scheduler(args.jobs)

    def unit_job(name, folder):
        return lambda: record(name, *run_unit(name, folder, args))

    def top_job(name, folder, model):
        return lambda: record(name, *run_top(name, folder, model, args))

    # Build the two-engine bench first, since its tests wait for it
    def top_build_job():
        work = pathlib.Path(args.build) / TOP_BENCH
        start = time.monotonic()
        report(f"start  {TOP_BENCH} build for {len(tops)} tests")
        work.mkdir(parents=True, exist_ok=True)
        # Rewrite the option file only when it changes, so Verilator can skip an up-to-date build
        files = work / "files.f"
        text = "\n".join(options) + "\n"
        if not files.exists() or files.read_text() != text:
            files.write_text(text)
        model = build("tb_top", ["-f", str(work / "files.f")], work,
                      args.top_build_jobs or args.build_jobs, args)
        if model is None:
            report(f"FAIL   {TOP_BENCH} build ({work / 'build.log'})")
        else:
            report(f"built  {TOP_BENCH} ({time.monotonic() - start:.0f} s{build_split(work)})")
        # Start the full forms with the largest budgets first, since a budget follows a test's length
        if args.budgets:
            order = sorted(tops.items(), key=lambda item: -args.budgets[item[0]])
        else:
            order = sorted(tops.items(), key=lambda item: item[0] not in TOP_FIRST)
        for name, folder in order:
            scheduler.add(0, top_job(name, folder, model))

    if tops:
        scheduler.add(0, top_build_job)
    for name, folder in units.items():
        scheduler.add(1, unit_job(name, folder))
    scheduler.run()

    if known_failed:
        print(f"known issues still failing: {len(known_failed)} ({', '.join(sorted(known_failed))})")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
