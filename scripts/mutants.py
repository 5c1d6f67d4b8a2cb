#!/usr/bin/env python3
# ============================================================================
# mutants.py : draws one-line RTL faults and runs their tests
# ============================================================================
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import tempfile
from concurrent.futures import ThreadPoolExecutor

# Fixed list of operators, tried in this order on a drawn line. "<=" is left
# out, because in Verilog it is mostly the non-blocking assignment.
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    ("~", ""),
    ("!", ""),
]

CONTROL_WORDS = re.compile(r"valid|ready|state|busy|last|first|count|cnt|ptr|credit|free|full|empty|"
                           r"done|err|flag|abort|hold|pend|head|tail")

FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]


def unit_files(unit):
    files = sorted(f for f in os.listdir("rtl") if f.endswith(".v") and
                   (f == "thm_%s.v" % unit or f.startswith("thm_%s_" % unit)))
    return [os.path.join("rtl", f) for f in files]


def candidates(unit):
    control, datapath = [], []
    for path in unit_files(unit):
        for number, text in enumerate(open(path).read().splitlines(), 1):
            code = text.split("//", 1)[0]
            if not code.strip() or code.strip().startswith(("input", "output", "wire [", "reg [",
                                                            "localparam", "parameter", "`")):
                continue
            if not any(old in code for old, _ in OPERATORS):
                continue
            target = control if CONTROL_WORDS.search(code) else datapath
            target.append("%s:%d" % (path, number))
    return control, datapath


def shuf(lines, count, seed):
    if not lines or count <= 0:
        return []
    source = os.path.join(tempfile.gettempdir(), "mutant_seed_%d" % seed)
    with open(source, "wb") as out:
        out.write((str(seed) * 4096).encode())
    result = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def mutate(text):
    for old, new in OPERATORS:
        code, sep, comment = text.partition("//")
        if old in code:
            return code.replace(old, new, 1) + sep + comment
    return None


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return [row for row in csv.DictReader(
            (line for line in handle if not line.startswith("#")), delimiter="\t")]


def write_table(path, rows, header):
    with open(path, "w") as handle:
        handle.write(header)
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


HEADER = ("# Deliberate test bugs: each row is a one-line fault planted in a copy of\n"
          "# the RTL to show that its test fails. None of them is in the product.\n"
          "# Drawn by scripts/mutants.py draw; rows are only ever appended.\n")


def draw(args):
    rows = read_table(args.table)
    taken = {(r["file"], r["line"]) for r in rows}
    next_id = max([int(r["id"][1:]) for r in rows] + [0]) + 1
    for spec in args.share:
        unit, count, test, controls = spec.split(":")
        control, datapath = candidates(unit)
        control = [c for c in control if tuple(c.rsplit(":", 1)) not in taken]
        datapath = [c for c in datapath if tuple(c.rsplit(":", 1)) not in taken]
        count = int(count)
        picks = [("control", c) for c in shuf(control, int(controls), args.seed)]
        picks += [("datapath", c) for c in shuf(datapath, count - len(picks), args.seed)]
        for kind, where in picks:
            path, number = where.rsplit(":", 1)
            old = open(path).read().splitlines()[int(number) - 1]
            new = mutate(old)
            rows.append({"id": "M%02d" % next_id, "unit": unit, "file": path, "line": number,
                         "kind": kind, "old": old.strip(), "new": new.strip(), "test": test})
            next_id += 1
    write_table(args.table, rows, HEADER)


def read_names(path):
    names = set()
    if os.path.exists(path):
        for line in open(path):
            line = line.split("#", 1)[0].strip()
            if line:
                names.add(line)
    return names


def run_row(row, timeout):
    work = tempfile.mkdtemp(prefix="mutant_")
    try:
        for folder in ("rtl", "dv", "tools", "scripts"):
            shutil.copytree(folder, os.path.join(work, folder))
        shutil.copy("Makefile", work)
        target = os.path.join(work, row["file"])
        lines = open(target).read().splitlines(True) if os.path.exists(target) else []
        index = int(row["line"]) - 1
        if index >= len(lines) or lines[index].strip() != row["old"]:
            # Edits above a row's line move it, and a split of the module
            # moves it to another file of its unit. Its stripped text, found
            # exactly once, still names the line.
            matches = []
            others = [path for path in unit_files(row["unit"]) if path != row["file"]]
            for group in ([row["file"]], others):
                for path in group:
                    if os.path.exists(os.path.join(work, path)):
                        found = open(os.path.join(work, path)).read().splitlines(True)
                        matches += [(path, n) for n, text in enumerate(found) if text.strip() == row["old"]]
                if matches:
                    break
            if len(matches) != 1:
                return row, "line gone"
            target = os.path.join(work, matches[0][0])
            lines = open(target).read().splitlines(True)
            index = matches[0][1]
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"] + "\n"
        open(target, "w").writelines(lines)

        # A copy that does not build is no kill
        build = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                                "-Irtl", "-f", "rtl/thm.f", "--top-module", "thm_top"],
                               cwd=work, capture_output=True, text=True)
        if build.returncode != 0:
            return row, "does not build"

        vectors = os.path.abspath("build")
        try:
            result = subprocess.run(["make", "-s", "BUILD=" + vectors, "run-" + row["test"]], cwd=work,
                                    capture_output=True, text=True, timeout=timeout)
        except subprocess.TimeoutExpired:
            return row, "survived (wall-clock time-out)"
        return row, "killed" if result.returncode != 0 else "survived"
    finally:
        shutil.rmtree(work, ignore_errors=True)


def run(args):
    rows = read_table(args.table)
    joined = read_names(args.joined)
    active = [r for r in rows if r["unit"] in joined and (not args.only or r["id"] in args.only)]
    if not active:
        print("no mutant rows of joined units to run")
        sys.exit(1)
    waived = read_names(args.waived)
    # Rows proved equivalent are not run, because their proofs run outside CI
    proved = read_names(args.proved)
    for row in active:
        if row["id"] in proved:
            print("%-4s %-8s %-32s %s" % (row["id"], row["unit"], row["test"], "proved equivalent"))
    active = [r for r in active if r["id"] not in proved]
    survivors = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome in pool.map(lambda r: run_row(r, args.timeout), active):
            print("%-4s %-8s %-32s %s" % (row["id"], row["unit"], row["test"], outcome), flush=True)
            if outcome != "killed" and row["id"] not in waived:
                survivors.append(row["id"])
    print("%d run, %d proved equivalent, %d waived, %d not killed" %
          (len(active), len(proved & {r["id"] for r in rows}), len(waived), len(survivors)))
    sys.exit(1 if survivors else 0)


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--table", default="dv/mutants.tsv")
    p_draw.add_argument("--seed", type=int, default=2026)
    p_draw.add_argument("share", nargs="+", help="unit:count:test:controls")
    p_run = sub.add_parser("run")
    p_run.add_argument("--table", default="dv/mutants.tsv")
    p_run.add_argument("--joined", default="dv/mutants_joined.txt")
    p_run.add_argument("--waived", default="dv/mutants_waived.txt")
    p_run.add_argument("--proved", default="dv/mutants_proved.txt")
    p_run.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    p_run.add_argument("--timeout", type=int, default=900)
    p_run.add_argument("--only", nargs="*", help="row ids to run")
    args = parser.parse_args()
    draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    main()
