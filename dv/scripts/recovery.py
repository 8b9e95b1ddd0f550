#!/usr/bin/env python3
"""Run the selective-recovery sample of sack_recovery at one seed and check its goodput."""

import argparse
import pathlib
import re
import shutil
import subprocess
import sys

TEST = "sack_recovery"
RUNS = ("lossless", "lossy")
GOODPUT_TARGET = 0.97
SUMMARY = re.compile(r"\b\d+ passed, 0 failed\s*$", re.MULTILINE)
CYCLES = {
    "lossless": re.compile(r"^tb: recovery: lossless run (\d+) cycles", re.MULTILINE),
    "lossy": re.compile(r"^tb: recovery: lossy run (\d+) cycles", re.MULTILINE),
}


def run_cycles(run, log):
    """Return the cycles of one run from its log, or None after saying why."""
    if not log.exists():
        print(f"error: no log of the {run} run at {log}")
        return None
    text = log.read_text(errors="replace")
    found = CYCLES[run].search(text)
    if not found:
        print(f"error: no cycles of the {run} run in {log}")
        return None
    if not SUMMARY.search(text):
        print(f"error: the {run} run in {log} did not pass every check")
    return int(found.group(1))


def compare(lossless_log, lossy_log):
    """Print the goodput of the lossy run against the lossless one; return 0 when it is met."""
    lossless = run_cycles("lossless", lossless_log)
    lossy = run_cycles("lossy", lossy_log)
    if lossless is None or lossy is None or lossy == 0:
        print("tb: recovery: goodput not measured")
        return 1
    goodput = lossless / lossy
    print(f"tb: recovery: goodput {goodput:.4f} of the lossless run ({lossless} over {lossy} "
          f"cycles), target at least {GOODPUT_TARGET:.2f}")
    passed = all(SUMMARY.search(log.read_text(errors="replace"))
                 for log in (lossless_log, lossy_log))
    return 0 if passed and goodput >= GOODPUT_TARGET else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", default="1")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--timeout", type=int, default=86400, help="seconds per run")
    parser.add_argument("--compare", nargs=2, metavar=("LOSSLESS_LOG", "LOSSY_LOG"),
                        help="only compare two logs of runs made elsewhere")
    args = parser.parse_args()
    if args.compare:
        return compare(*(pathlib.Path(log) for log in args.compare))

    # Run the two runs one after the other on one build, each kept in its own folder
    build = pathlib.Path(args.build)
    status = 0
    for run in RUNS:
        print(f"recovery: {run} run of the sample at seed {args.seed}", flush=True)
        code = subprocess.run([
            sys.executable, "dv/scripts/run_tests.py", "--full", "--build", str(build),
            "--seed", str(args.seed), "--jobs", "1", "--timeout", str(args.timeout),
            "--plusarg", "+recovery_sample", "--plusarg", f"+recovery_run={run}", TEST,
        ]).returncode
        status |= code != 0
        kept = build / f"{run}_seed{args.seed}"
        shutil.rmtree(kept, ignore_errors=True)
        if (build / TEST).exists():
            shutil.move(str(build / TEST), str(kept))
        log = kept / "sim.log"
        if log.exists():
            print("\n".join(line for line in log.read_text(errors="replace").splitlines()
                            if line.startswith("tb: recovery:")), flush=True)
    status |= compare(build / f"lossless_seed{args.seed}" / "sim.log",
                      build / f"lossy_seed{args.seed}" / "sim.log")
    return status


if __name__ == "__main__":
    sys.exit(main())
