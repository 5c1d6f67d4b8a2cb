#!/usr/bin/env python3
# ============================================================================
# eqy_mutant.py : prove a mutant row equivalent to the product
# ============================================================================
import argparse
import csv
import os
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))


def find_row(table, ident):
    with open(table) as handle:
        rows = csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t")
        for row in rows:
            if row["id"] == ident:
                return row
    sys.exit("no row %s in %s" % (ident, table))


def plant(path, row):
    lines = open(path).read().splitlines(True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            sys.exit("%s: the line of %s is found %d times" % (row["file"], row["id"], len(matches)))
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    open(path, "w").writelines(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("rows", nargs="+", help="row ids with a dv/formal/<id>.eqy or <id>.sby")
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants.tsv"))
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mut", "eqy"))
    args = parser.parse_args()

    failed = []
    for ident in args.rows:
        row = find_row(args.table, ident)
        work = os.path.join(args.build, ident)
        shutil.rmtree(work, ignore_errors=True)

        # Product in gold/, the same tree with the row planted in gate/
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "gold"))
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "gate"))
        plant(os.path.join(work, "gate", os.path.basename(row["file"])), row)
        for name in os.listdir(HERE):
            if name.startswith(ident):
                shutil.copy(os.path.join(HERE, name), work)

        # A row whose fault only hides under a rule of the unit's environment
        # has a miter with that rule as an assumption, proved by k-induction
        if os.path.exists(os.path.join(HERE, ident + ".sby")):
            command = ["sby", "-f", ident + ".sby"]
        else:
            command = ["eqy", "-f", "-j", str(os.cpu_count() or 2), ident + ".eqy"]
        result = subprocess.run(command, cwd=work, capture_output=True, text=True)
        with open(os.path.join(work, "proof.log"), "w") as log:
            log.write(result.stdout + result.stderr)
        outcome = "equivalent" if result.returncode == 0 else "not proved"
        print("%-4s %-28s %s" % (ident, row["file"], outcome), flush=True)
        if result.returncode != 0:
            failed.append(ident)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
