#!/usr/bin/env python3
# ============================================================================
# coverage_check.py : RTL line and branch coverage against target
# ============================================================================
import argparse
import collections
import re
import sys

import coverage_data

# Instances and parameter sets of one module share their points: a point is
# hit when any instance of it is hit, as in the annotated sources.
POINT_KEYS = ("f", "l", "n", "t", "o", "S")

UNIT_OF = re.compile(r"rtl/thm_(mfg|ldl|sub|dmp|map|segbuf|pack|dma|ram|seq|recip)")
UNIT_OWNER = {"recip": "ldl"}


def read_points(path):
    points = collections.OrderedDict()
    try:
        for _, fields, count, text in coverage_data.records(path):
            if fields.get("t") not in ("line", "branch") or not fields["f"].startswith("rtl/"):
                continue
            key = tuple(fields.get(name, "") for name in POINT_KEYS)
            point = points.setdefault(key, [0, []])
            point[0] += count
            point[1].append(text)
    except ValueError as error:
        sys.exit(str(error))
    return points


def find_line(source, text, start, where):
    found = [number for number, line in enumerate(source, 1) if number >= start and text in line]
    if not found or (start == 1 and len(found) > 1):
        sys.exit("%s: '%s' found on %d lines" % (where, text, len(found)))
    return found[0]


def read_exclusions(path):
    """Entries are FILE | TEXT [.. LAST TEXT] | TYPE | REASON, found by source text."""
    exclusions = []
    for number, text in enumerate(open(path), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = [field.strip() for field in text.split("|")]
        where = "%s:%d" % (path, number)
        if len(fields) != 4 or fields[2] not in ("line", "branch") or not fields[3]:
            sys.exit("%s: expected FILE | TEXT [.. LAST TEXT] | TYPE | REASON" % where)
        source = open(fields[0]).read().splitlines()
        span = fields[1].split(" .. ")
        first = find_line(source, span[0], 1, where)
        last = find_line(source, span[-1], first, where) if len(span) > 1 else first
        exclusions.append((fields[0], first, last, fields[2]))
    return exclusions


def unit(path):
    match = UNIT_OF.match(path)
    if not match:
        return "shared"
    return UNIT_OWNER.get(match.group(1), match.group(1))


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--write", help="RTL points left after exclusions, for annotation")
    parser.add_argument("--summary", help="per-file table")
    parser.add_argument("--uncovered", help="list of points never hit")
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()

    points = read_points(args.data)
    if not points:
        sys.exit("no RTL line or branch points in %s" % args.data)

    # Exclusions
    status = 0
    for path, first, last, kind in read_exclusions(args.exclusions):
        keys = [key for key in points
                if key[0] == path and first <= int(key[1]) <= last and key[3] == kind]
        if not keys:
            print("exclusion %s:%d-%d %s matches no point" % (path, first, last, kind))
            status = 1
        for key in keys:
            del points[key]

    # Per-file and per-unit counts
    files = collections.defaultdict(lambda: [0, 0, 0, 0])
    for key, (count, _) in points.items():
        column = 0 if key[3] == "line" else 2
        files[key[0]][column] += 1
        files[key[0]][column + 1] += count > 0
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for path, counts in files.items():
        for total in (units[unit(path)], units["total"]):
            for column in range(4):
                total[column] += counts[column]

    # Tables
    row = "%-26s %7s %7s %7s   %7s %7s %7s"
    table = [row % ("file", "lines", "hit", "%", "branch", "hit", "%")]
    for path in sorted(files):
        lines, lines_hit, branches, branches_hit = files[path]
        table.append(row % (path, lines, lines_hit, "%.1f" % percent(lines_hit, lines),
                            branches, branches_hit, "%.1f" % percent(branches_hit, branches)))
    table.append("")
    table.append(row % ("unit", "lines", "hit", "%", "branch", "hit", "%"))
    for name in sorted(units, key=lambda name: (name == "total", name)):
        lines, lines_hit, branches, branches_hit = units[name]
        line_pct, branch_pct = percent(lines_hit, lines), percent(branches_hit, branches)
        mark = "" if min(line_pct, branch_pct) >= args.target else "   below %.0f%%" % args.target
        table.append(row % (name, lines, lines_hit, "%.1f" % line_pct,
                            branches, branches_hit, "%.1f" % branch_pct) + mark)
        if mark:
            status = 1
    print("\n".join(table))
    if args.summary:
        open(args.summary, "w").write("\n".join(table) + "\n")

    # Points never hit, and the data left for annotation
    if args.uncovered:
        with open(args.uncovered, "w") as out:
            for key, (count, _) in sorted(points.items(), key=lambda item: (item[0][0], int(item[0][1]))):
                if count == 0:
                    out.write("%s:%s  %-6s %-10s lines %s\n" % (key[0], key[1], key[3], key[4], key[5]))
    if args.write:
        with open(args.write, "w", encoding="latin-1") as out:
            out.write("# SystemC::Coverage-3\n")
            for _, texts in points.values():
                out.writelines(texts)
    return status


if __name__ == "__main__":
    sys.exit(main())
