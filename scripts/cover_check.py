#!/usr/bin/env python3
# ============================================================================
# cover_check.py : test plan cover points against their exclusions
# ============================================================================
import argparse
import collections
import os
import re
import sys

import coverage_data

COVERGROUP = re.compile(r"^\s*covergroup\s+(\w+)", re.M)
COVER_PROPERTY = re.compile(r"(\w+)\s*:\s*cover\s+property")


def read_data(path, scope):
    """Covergroup bins and the cover properties under scope, with counts.
    Every line must be the header or a point."""
    points = collections.OrderedDict()
    try:
        for number, fields, count, _ in coverage_data.records(path):
            if "t" not in fields or "h" not in fields:
                sys.exit("%s:%d: point without type or name" % (path, number))
            if fields["t"] == "covergroup":
                name = fields["h"]
            elif fields["t"] == "user" and fields["h"].startswith(scope + "."):
                name = fields["h"]
            else:
                continue
            points[name] = points.get(name, 0) + count
    except ValueError as error:
        sys.exit(str(error))
    return points


def read_sources(paths):
    """Covergroup names and cover property labels declared in the sources."""
    groups, labels = [], []
    for path in paths:
        text = open(path).read()
        groups += COVERGROUP.findall(text)
        labels += COVER_PROPERTY.findall(text)
    if not groups and not labels:
        sys.exit("no covergroup or cover property in %s" % " ".join(paths))
    return groups, labels


def read_exclusions(path):
    """Entries are POINT | REASON."""
    entries = collections.OrderedDict()
    for number, text in enumerate(open(path), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = [field.strip() for field in text.split("|")]
        if len(fields) != 2 or not fields[0] or not fields[1]:
            sys.exit("%s:%d: expected POINT | REASON" % (path, number))
        entries[fields[0]] = (fields[1], number)
    return entries


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", help="merged coverage data")
    parser.add_argument("--sources", nargs="+", required=True, help="files that declare the cover points")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--scope", default="tb_top", help="hierarchy of the cover properties counted")
    parser.add_argument("--runs", nargs="*", default=[], help="data of single runs, to name the runs that hit")
    parser.add_argument("--report", help="table of every point")
    args = parser.parse_args()

    points = read_data(args.data, args.scope)
    groups, labels = read_sources(args.sources)
    exclusions = read_exclusions(args.exclusions)
    status = 0

    # Every declared group and property must be in the data
    for group in groups:
        if not any(name.split(".")[0] == group for name in points):
            print("covergroup %s has no points in %s" % (group, args.data))
            status = 1
    for label in labels:
        if not any(name.split(".")[-1] == label for name in points):
            print("cover property %s has no point under %s in %s" % (label, args.scope, args.data))
            status = 1

    # Runs that hit each point
    hits = collections.defaultdict(list)
    for path in args.runs:
        run = os.path.splitext(os.path.basename(path))[0]
        for name, count in read_data(path, args.scope).items():
            if count:
                hits[name].append(run)

    # Points against exclusions
    rows = []
    missed = 0
    for name, count in points.items():
        if name in exclusions:
            reason, number = exclusions[name]
            if count:
                print("%s:%d: %s is excluded but hit %d times" % (args.exclusions, number, name, count))
                status = 1
            rows.append((name, count, "excluded: " + reason))
        elif count == 0:
            print("cover point %s not hit" % name)
            missed += 1
            status = 1
            rows.append((name, count, "NOT HIT"))
        else:
            rows.append((name, count, " ".join(hits.get(name, []))))
    for name, (reason, number) in exclusions.items():
        if name not in points:
            print("%s:%d: %s matches no point" % (args.exclusions, number, name))
            status = 1

    hit = sum(1 for _, count, _ in rows if count)
    excluded = sum(1 for name, _, _ in rows if name in exclusions)
    summary = "cover points: %d of %d hit, %d excluded, %d missed" % (hit, len(rows), excluded, missed)
    print(summary)
    if args.report:
        width = max(len(name) for name, _, _ in rows) if rows else 10
        with open(args.report, "w") as out:
            for name, count, where in rows:
                out.write("%-*s %10d  %s\n" % (width, name, count, where))
            out.write(summary + "\n")
    return status


if __name__ == "__main__":
    sys.exit(main())
