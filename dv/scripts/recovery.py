#!/usr/bin/env python3
"""Run the selective-recovery sample of sack_recovery and check its goodput.

Every seed needs a lossless and a lossy run. Each runs as its own process in its own folder,
up to --jobs at a time, and the goodput of a seed is its lossless cycles over its lossy cycles.
"""

import argparse
import os
import pathlib
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

TEST = "sack_recovery"
RUNS = ("lossless", "lossy")
GOODPUT_TARGET = 0.97
POST = pathlib.Path("dv/top") / TEST / "post.sh"
SUMMARY = re.compile(r"\b\d+ passed, 0 failed\s*$", re.MULTILINE)
CYCLES = {
    "lossless": re.compile(r"^tb: recovery: lossless run (\d+) cycles", re.MULTILINE),
    "lossy": re.compile(r"^tb: recovery: lossy run (\d+) cycles", re.MULTILINE),
}


def run_folder(build, run, seed):
    return pathlib.Path(build) / f"recovery_{run}_seed{seed}"


def simulate(model, folder, run, seed, timeout, plusargs):
    """Run one run of the sample on a built model and the test's frame check; return a status."""
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    command = [str(model), "+verilator+rand+reset+2", f"+verilator+seed+{seed}", f"+test={TEST}",
               "+recovery_sample", f"+recovery_run={run}", *plusargs]
    print(f"recovery: start the {run} run at seed {seed} in {folder}", flush=True)
    env = dict(os.environ, BENCH_BUILD=str(folder))
    with open(folder / "sim.log", "w") as out:
        try:
            code = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, env=env, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            out.write(f"\nerror: timed out after {timeout} s\n")
            code = None
    text = (folder / "sim.log").read_text(errors="replace")
    if code is None:
        status = "timeout"
    elif code != 0 or "%Error" in text or not SUMMARY.search(text):
        status = "fail"
    else:
        with open(folder / "post.log", "w") as out:
            code = subprocess.run(["bash", str(POST), str(folder)], stdout=out,
                                  stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                  env=env).returncode
        status = "pass" if code == 0 else "fail"
    (folder / "status").write_text(status + "\n")
    print(f"recovery: the {run} run at seed {seed} ended: {status}", flush=True)
    for line in text.splitlines():
        if line.startswith("tb: recovery:"):
            print(f"recovery: seed {seed}: {line}", flush=True)
    return status


def run_cycles(run, log):
    """Return the cycles of one run from its log, or None after saying why."""
    if not log.exists():
        print(f"error: no log of the {run} run at {log}")
        return None
    found = CYCLES[run].search(log.read_text(errors="replace"))
    if not found:
        print(f"error: no cycles of the {run} run in {log}")
        return None
    return int(found.group(1))


def compare(lossless_log, lossy_log):
    """Print the goodput of the lossy run against the lossless one; return 0 when it is met."""
    lossless = run_cycles("lossless", lossless_log)
    lossy = run_cycles("lossy", lossy_log)
    if lossless is None or not lossy:
        print(f"tb: recovery: goodput not measured ({lossy_log})")
        return 1
    goodput = lossless / lossy
    print(f"tb: recovery: goodput {goodput:.4f} of the lossless run ({lossless} over {lossy} "
          f"cycles), target at least {GOODPUT_TARGET:.2f} ({lossy_log})", flush=True)
    return 0 if goodput >= GOODPUT_TARGET else 1


def build_model(build, seed, timeout, plusargs):
    """Build the make test model by running the lossless run of the first seed through it."""
    command = [sys.executable, "dv/scripts/run_tests.py", "--full", "--build", str(build),
               "--seed", str(seed), "--jobs", "1", "--timeout", str(timeout),
               "--plusarg", "+recovery_sample", "--plusarg", "+recovery_run=lossless",
               *(f"--plusarg={plusarg}" for plusarg in plusargs), TEST]
    print(f"recovery: build the model and run the lossless run at seed {seed}", flush=True)
    code = subprocess.run(command).returncode
    folder = run_folder(build, "lossless", seed)
    shutil.rmtree(folder, ignore_errors=True)
    if (pathlib.Path(build) / TEST).exists():
        shutil.move(str(pathlib.Path(build) / TEST), str(folder))
    return pathlib.Path(build) / "two_engine" / "obj_dir" / "tb_top", code == 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", nargs="+", default=["1"])
    parser.add_argument("--build", default="build/test",
                        help="build folder of the model and of the run folders")
    parser.add_argument("--model", help="a model built already, such as a development build")
    parser.add_argument("--jobs", type=int, default=2, help="runs at a time")
    parser.add_argument("--runs", nargs="+", choices=RUNS, default=list(RUNS),
                        help="only these runs, on a model given with --model; a seed is then "
                             "compared only if both its logs are there")
    parser.add_argument("--timeout", type=int, default=86400, help="seconds per run")
    parser.add_argument("--plusarg", action="append", default=[],
                        help="further plusarg of every run, such as +recovery_ways=2")
    parser.add_argument("--compare", nargs=2, metavar=("LOSSLESS_LOG", "LOSSY_LOG"),
                        help="only compare the logs of two runs")
    args = parser.parse_args()
    if args.compare:
        return compare(*(pathlib.Path(log) for log in args.compare))

    # Build through run_tests.py unless a model is given, then run the other runs side by side
    status = 0
    # Start every lossy run before the later lossless runs, which vary little from seed to seed
    jobs = [("lossless", args.seeds[0])] + [("lossy", seed) for seed in args.seeds] + \
        [("lossless", seed) for seed in args.seeds[1:]]
    jobs = [job for job in jobs if job[0] in args.runs]
    if args.model:
        model = pathlib.Path(args.model)
    elif len(args.runs) < len(RUNS):
        print("error: --runs needs --model")
        return 1
    else:
        model, built = build_model(args.build, args.seeds[0], args.timeout, args.plusarg)
        status |= not built
        jobs.remove(("lossless", args.seeds[0]))
    if not model.exists():
        print(f"error: no model at {model}")
        return 1
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(
            lambda job: simulate(model.resolve(), run_folder(args.build, *job), *job,
                                 args.timeout, args.plusarg), jobs))
    status |= any(result != "pass" for result in results)

    # Compare the runs of each seed
    for seed in args.seeds:
        if len(args.runs) < len(RUNS) and not all(
                (run_folder(args.build, run, seed) / "sim.log").exists() for run in RUNS):
            print(f"recovery: seed {seed} not compared, its other run is not there")
            status = 1
            continue
        status |= compare(run_folder(args.build, "lossless", seed) / "sim.log",
                          run_folder(args.build, "lossy", seed) / "sim.log")
    print(f"recovery: {'pass' if status == 0 else 'fail'} at seeds {' '.join(args.seeds)}")
    return status


if __name__ == "__main__":
    sys.exit(main())
