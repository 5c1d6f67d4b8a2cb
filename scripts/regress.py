#!/usr/bin/env python3
# ============================================================================
# regress.py : run make test targets in parallel and summarize
# ============================================================================
import argparse
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor


def known_failures(path):
    names = set()
    if os.path.exists(path):
        for line in open(path):
            line = line.split("#", 1)[0].strip()
            if line:
                names.add(line.split()[0])
    return names


def run_one(target, logdir, timeout):
    log = os.path.join(logdir, target + ".log")
    start = time.time()
    with open(log, "w") as out:
        try:
            rc = subprocess.run(["make", "-s", "run-" + target], stdout=out,
                                stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            out.write("\nwall-clock time-out after %d s\n" % timeout)
            rc = 124
    return target, rc, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("targets", nargs="+")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--logdir", default="build/logs")
    parser.add_argument("--known", default="dv/known_failures.txt")
    args = parser.parse_args()

    os.makedirs(args.logdir, exist_ok=True)
    known = known_failures(args.known)
    passed = failed = known_failed = 0
    unexpected = []

    # Targets side by side, one log each
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_one, t, args.logdir, args.timeout) for t in args.targets]
        for job in jobs:
            target, rc, seconds, log = job.result()
            if rc == 0:
                passed += 1
                state = "PASS"
            elif target in known:
                known_failed += 1
                state = "FAIL (known issue)"
            else:
                failed += 1
                unexpected.append(target)
                state = "FAIL"
            print("%-40s %-20s %6.1f s  %s" % (target, state, seconds, log), flush=True)

    for target in unexpected:
        print("\n---- tail of %s ----" % target)
        lines = open(os.path.join(args.logdir, target + ".log")).read().splitlines()
        print("\n".join(lines[-30:]))

    # A known issue fails its run but not the suite, so the closing line
    # counts it apart.
    print("known issues failing: %d, listed in %s and not counted as failed below" % (known_failed, args.known))
    print("%d passed, %d failed" % (passed, failed))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
