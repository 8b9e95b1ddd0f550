#!/usr/bin/env python3
"""Build and run the unit and top-level testbenches with Verilator."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys
import threading
import time

BENCH_GLOBS = ("dv/unit/*/files.f", "dv/top/*/files.f")
KNOWN_ISSUES = pathlib.Path("dv/known_issues.txt")
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal",
    "--x-assign", "unique", "--x-initial", "unique",
]
SUMMARY = re.compile(r"\b\d+ passed, 0 failed\s*$", re.MULTILINE)
PRINT_LOCK = threading.Lock()


def report(text):
    with PRINT_LOCK:
        print(text, flush=True)


def find_benches(names):
    benches = {}
    for pattern in BENCH_GLOBS:
        for files in sorted(pathlib.Path(".").glob(pattern)):
            name = files.parent.name
            if name in benches:
                sys.exit(f"error: two benches named {name}: {benches[name]} and {files.parent}")
            benches[name] = files.parent
    if names:
        missing = [name for name in names if name not in benches]
        if missing:
            sys.exit(f"error: no bench named {' '.join(missing)}")
        benches = {name: benches[name] for name in names}
    return benches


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


def run_bench(name, folder, args):
    """Return (status, detail): pass, fail, build-error or timeout."""
    work = pathlib.Path(args.build) / name
    work.mkdir(parents=True, exist_ok=True)
    (work / "status").unlink(missing_ok=True)
    top = f"tb_{name}"
    start = time.monotonic()
    report(f"start  {name}")

    # Build
    build = ["verilator", *VERILATOR_FLAGS, "--build-jobs", str(args.build_jobs),
             "-f", str(folder / "files.f"), "--top-module", top,
             "-Mdir", str(work / "obj_dir"), "-o", top]
    code = run_logged(build, work / "build.log", args.timeout)
    if code != 0:
        return "build-error", work / "build.log"

    # Simulate
    sim = [str(work / "obj_dir" / top), "+verilator+rand+reset+2",
           f"+verilator+seed+{args.seed}"]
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
    return "pass", f"{time.monotonic() - start:.0f} s"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("tests", nargs="*", help="bench names (default: all)")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--seed", default=os.environ.get("SEED", "1"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    benches = find_benches(args.tests)
    if not benches:
        print("error: no testbench found")
        print("0 passed, 0 failed")
        return 1
    known = read_known_issues()
    print(f"running {len(benches)} benches, {args.jobs} at a time, seed {args.seed}", flush=True)

    passed, failed, known_failed = [], [], []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_bench, name, folder, args): name
                   for name, folder in benches.items()}
        for future in concurrent.futures.as_completed(futures):
            name = futures[future]
            status, detail = future.result()
            (pathlib.Path(args.build) / name / "status").write_text(status + "\n")
            if status == "pass":
                passed.append(name)
                note = "  (known issue now passes, remove it from the list)" if name in known else ""
                report(f"PASS   {name} ({detail}){note}")
            elif name in known:
                known_failed.append(name)
                report(f"KNOWN  {name}: {status}, {known[name]} ({detail})")
            else:
                failed.append(name)
                lines = [f"FAIL   {name}: {status} ({detail})"]
                if isinstance(detail, pathlib.Path) and detail.exists():
                    lines += [f"       {line}"
                              for line in detail.read_text(errors="replace").splitlines()[-15:]]
                report("\n".join(lines))

    if known_failed:
        print(f"known issues still failing: {len(known_failed)} ({', '.join(sorted(known_failed))})")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
