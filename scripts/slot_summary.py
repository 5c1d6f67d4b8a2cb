#!/usr/bin/env python3
# ============================================================================
# slot_summary.py : reference slot runs, one line each
# ============================================================================
import argparse
import re
import sys

CASE = re.compile(r"case reference_slot seed (\d+): latency (\d+)")
SLOT = re.compile(r"slot: (\d+) cycles \(target (\d+)\), multiplier utilization ([\d.]+)%")
IDS = re.compile(r"lane utilization A [\d.]+% B [\d.]+%, read IDs ([\d.]+)")
EXIT = re.compile(r"^exit (\d+)$", re.M)

# The memory model adds a uniform jitter of 0 to 64 cycles to every read
JITTER_MEAN = 32


def parse(path):
    text = open(path).read()
    case, slot, code = CASE.search(text), SLOT.search(text), EXIT.search(text)
    if not (case and slot and code):
        return None
    ids = IDS.findall(text)
    return {"seed": int(case.group(1)), "latency": int(case.group(2)), "cycles": int(slot.group(1)),
            "target": int(slot.group(2)), "util": float(slot.group(3)),
            "ids": ids[-1] if ids else "-", "passed": int(code.group(1)) == 0}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sweep", action="store_true", help="logs of a read latency sweep")
    parser.add_argument("logs", nargs="+")
    args = parser.parse_args()

    print("%-6s %8s %13s %9s %11s %9s  %s" % ("seed", "latency", "mean latency", "cycles", "utilization",
                                             "read IDs", "result"))
    status = 0
    best = None
    for path in args.logs:
        run = parse(path)
        if run is None:
            print("%s: no slot result (run did not finish)" % path)
            status = 1
            continue
        met = run["passed"] and run["cycles"] <= run["target"]
        print("%-6d %8d %13d %9d %10.1f%% %9s  %s" % (run["seed"], run["latency"], run["latency"] + JITTER_MEAN,
                                                     run["cycles"], run["util"], run["ids"],
                                                     "met" if met else "missed"))
        if args.sweep:
            if met and (best is None or run["latency"] > best):
                best = run["latency"]
        elif not met:
            status = 1
    if args.sweep:
        if best is None:
            print("no latency of the sweep meets the slot targets")
            status = 1
        else:
            print("largest mean read latency meeting the slot targets: %d cycles (latency %d)"
                  % (best + JITTER_MEAN, best))
    sys.exit(status)


if __name__ == "__main__":
    main()
