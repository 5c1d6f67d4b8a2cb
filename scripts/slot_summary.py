#!/usr/bin/env python3
# ============================================================================
# slot_summary.py : slot runs and sweeps, one line each
# ============================================================================
import argparse
import re
import sys

CASE = re.compile(r"case (reference_slot|(irc|prec)_slot_share_(\d+)) seed (\d+): latency (\d+)")
SLOT = re.compile(r"slot: (\d+) cycles \(target (\d+)\), multiplier utilization ([\d.]+)%")
IDS = re.compile(r"lane utilization A [\d.]+% B [\d.]+%, read IDs ([\d.]+)")
EXIT = re.compile(r"^exit (\d+)$", re.M)

# The memory model adds a uniform jitter of 0 to 64 cycles to every read
JITTER_MEAN = 32

# Slot of 273 PRBs, DMRS on symbols 2 and 11, so 144 data REs per PRB
SLOT_PRBS = 273
RES_PER_PRB = 144


def parse(path):
    text = open(path).read()
    case, slot, code = CASE.search(text), SLOT.search(text), EXIT.search(text)
    if not (case and slot and code):
        return None
    ids = IDS.findall(text)
    return {"seed": int(case.group(4)), "latency": int(case.group(5)), "kind": case.group(2),
            "prbs": int(case.group(3)) if case.group(3) else None, "cycles": int(slot.group(1)),
            "target": int(slot.group(2)), "util": float(slot.group(3)),
            "ids": ids[-1] if ids else "-", "passed": int(code.group(1)) == 0}


def share_summary(paths, margin=None):
    """One line per share with its last completion at each seed. A share
    meets the slot target only if it meets it at every seed. The share is
    the IRC feedback job's or the precoder job's, whose REs are not
    listed. With a margin, the share named is the largest that leaves at
    least that many cycles of the target at every seed."""
    shares = {}
    seeds = set()
    kind = None
    target = None
    status = 0
    for path in paths:
        run = parse(path)
        if run is None or run["prbs"] is None:
            print("%s: no slot result (run did not finish)" % path)
            status = 1
            continue
        within = run["cycles"] <= run["target"]
        result = "met" if within and run["passed"] else "missed" if not within else "failed"
        if result == "failed":
            print("%s: within the slot target, but the run failed" % path)
            status = 1
        shares.setdefault(run["prbs"], {})[run["seed"]] = (run["cycles"], result)
        seeds.add(run["seed"])
        kind = run["kind"]
        target = run["target"]
    job = "precoder job" if kind == "prec" else "feedback share"
    seeds = sorted(seeds)

    print("%5s %6s %6s" % ("PRBs", "share", "REs") + "".join(" %9s" % ("seed %d" % seed) for seed in seeds)
          + " %9s %7s  %s" % ("worst", "spare", "result"))
    rows = []
    for prbs in sorted(shares):
        runs = shares[prbs]
        worst = max(cycles for cycles, _ in runs.values())
        if len(runs) < len(seeds) or any(result == "failed" for _, result in runs.values()):
            result = "incomplete"
            status = 1
        else:
            result = "met" if all(result == "met" for _, result in runs.values()) else "missed"
        print("%5d %5.1f%% %6s" % (prbs, 100.0 * prbs / SLOT_PRBS, "-" if kind == "prec" else RES_PER_PRB * prbs)
              + "".join(" %9s" % (runs[seed][0] if seed in runs else "-") for seed in seeds)
              + " %9d %7d  %s" % (worst, target - worst, result))
        rows.append((prbs, worst, result))

    # With a margin, a share counts as met only with that many cycles to spare
    if margin is not None:
        rows = [(prbs, worst, "missed" if result == "met" and target - worst < margin else result)
                for prbs, worst, result in rows]
        spare = " with %d cycles to spare" % margin
    else:
        spare = ""

    # The answer stands only when the next larger share of the sweep misses,
    # or when the whole band meets the target
    best = None
    for number, (prbs, worst, result) in enumerate(rows):
        if result == "met" and number + 1 < len(rows) and rows[number + 1][2] == "missed":
            best = number
    if rows and rows[-1][0] == SLOT_PRBS and rows[-1][2] == "met" and all(row[2] == "met" for row in rows):
        print("every %s of the sweep meets the slot target%s, up to the whole band (%d cycles at worst)"
              % (job, spare, rows[-1][1]))
        return status
    if best is None:
        print("the sweep does not bracket the largest %s that meets the slot target%s" % (job, spare))
        return 1
    prbs, worst, _ = rows[best]
    above, above_worst, _ = rows[best + 1]
    if kind == "prec":
        print("largest precoder job meeting the slot target%s at every seed: %d PRBs (%.1f%% of %d), "
              "%d cycles at worst; %d PRBs take up to %d cycles" % (spare, prbs, 100.0 * prbs / SLOT_PRBS,
                                                                    SLOT_PRBS, worst, above, above_worst))
    else:
        print("largest feedback share meeting the slot target%s at every seed: %d PRBs (%.1f%% of %d), %d REs, "
              "%d cycles at worst; %d PRBs take up to %d cycles" % (spare, prbs, 100.0 * prbs / SLOT_PRBS, SLOT_PRBS,
                                                                    RES_PER_PRB * prbs, worst, above, above_worst))
    if any(result == "met" for share, _, result in rows if share > above):
        print("a larger share of the sweep meets the target again")
        status = 1
    return status


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sweep", action="store_true", help="logs of a read latency sweep")
    parser.add_argument("--share", action="store_true", help="logs of an IRC slot feedback share sweep")
    parser.add_argument("--margin", type=int, help="cycles of the target a share must leave at every seed")
    parser.add_argument("logs", nargs="+")
    args = parser.parse_args()
    if args.share:
        sys.exit(share_summary(args.logs, args.margin))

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
