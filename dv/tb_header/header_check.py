#!/usr/bin/env python3
# =============================================================================
# header_check.py : thm_regs.h against the interface chapter and the model
# =============================================================================

import argparse
import os
import re
import subprocess
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import formats            # noqa: E402
import reg_rules          # noqa: E402
import stimulus           # noqa: E402
import thm_model          # noqa: E402
import top_cases as tc    # noqa: E402

CHAPTER = os.path.join(ROOT, "doc", "interface.rst")

MASKS = (tc.DMRS_2_11, tc.DMRS_2_3, tc.DMRS_4_OCC, tc.DMRS_3_OCC, 1 << 2)
ORDERS = (2, 4, 6, 8)


def hexwords(data):
    return " ".join("%08x" % int.from_bytes(data[i:i + 4], "little") for i in range(0, len(data), 4))


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


class Expected:
    """Values that the header's output must match, each with its source."""

    def __init__(self):
        self.values = {}
        self.inputs = []

    def add(self, key, source, value):
        self.values.setdefault(key, []).append((source, value))

    def record(self, line):
        self.inputs.append(line)


# -----------------------------------------------------------------------------
# Interface chapter, section 4.2
# -----------------------------------------------------------------------------

def bits_mask(text):
    mask = 0
    for high, low in re.findall(r"\[(\d+)(?::(\d+))?\]", text):
        low = int(low) if low else int(high)
        mask |= ((1 << (int(high) - low + 1)) - 1) << low
    return mask


def chapter_registers(path):
    rows = []
    inside = False
    for line in open(path):
        if line.startswith(".. table:: Register map"):
            inside = True
            continue
        if inside and line.startswith(".. table::"):
            break
        match = re.match(r"\s+(0x[0-9A-Fa-f]+)\s+``([A-Z0-9_*]+)``\s+(?:(RO|RW|W1C)\s+(\S+)\s+)?(.*)$", line)
        if inside and match:
            offset, name, access, reset, fields = match.groups()
            rows.append((name, int(offset, 16), access, int(reset, 0) if reset else None, fields.strip()))
    if not rows:
        raise SystemExit("header_check: no register map found in %s" % path)
    return rows


def add_chapter(expected, rows):
    source = "interface chapter 4.2"
    by_name = {row[0]: row for row in rows}
    ring_step = by_name["R1_*"][1] - by_name["R0_BASE_LO"][1]
    for name, offset, access, reset, fields in rows:
        if name == "R1_*":
            continue
        copies = [(name, offset)]
        if name.startswith("R0_"):
            copies.append(("R1_" + name[3:], offset + ring_step))
        for copy, address in copies:
            expected.add("reg " + copy, source, "%x" % address)
            if bits_mask(fields):
                expected.add("mask " + copy, source, "%x" % bits_mask(fields))
        named = re.findall(r"\[(\d+)(?::(\d+))?\]\s+([A-Z][A-Z0-9_]*)\b\s*(\(reads 0\))?", fields)
        for high, low, field, reads_zero in named:
            expected.add("field %s.%s" % (name, field), source, "%x" % bits_mask("[%s%s]" % (high, ":" + low if low else "")))
        if name == "CTRL":
            readback = bits_mask(fields)
            for high, low, field, reads_zero in named:
                if reads_zero:
                    readback &= ~bits_mask("[%s]" % high)
            expected.add("readback CTRL", source, "%x" % readback)
        if name in ("ID", "MULTS"):
            expected.add("reset " + name, source, "%x" % reset)
    return {offset: name for name, offset, _, _, _ in rows} | {
        offset + ring_step: "R1_" + name[3:] for name, offset, _, _, _ in rows if name.startswith("R0_")}


# -----------------------------------------------------------------------------
# Model constants
# -----------------------------------------------------------------------------

def add_model_constants(expected, names):
    source = "reg_rules.FIELDS"
    for offset, access, mask, value in reg_rules.FIELDS:
        name = names[offset]
        if name == "ID":
            expected.add("reset ID", source, "%x" % value)
        if name == "MULTS":
            expected.add("reset MULTS", source, "%x" % value)
        else:
            expected.add("mask " + name, source, "%x" % mask)
        if name == "CTRL":
            expected.add("readback CTRL", source, "%x" % value)
    expected.add("reset MULTS", "reg_rules.MULTIPLIERS", "%x" % reg_rules.MULTIPLIERS)

    source = "top_cases"
    for name, offset in (("CTRL", tc.REG_CTRL), ("ERR", tc.REG_ERR), ("IRQ_COUNT", tc.REG_IRQ_COUNT),
                         ("IRQ_TIMER", tc.REG_IRQ_TIMER), ("C_BASE_LO", tc.REG_C_BASE_LO),
                         ("C_BASE_HI", tc.REG_C_BASE_HI), ("C_SIZE", tc.REG_C_SIZE), ("C_TAIL", tc.REG_C_TAIL)):
        expected.add("reg " + name, source, "%x" % offset)
    for ring, base in enumerate(tc.REG_RING):
        for name, offset in (("BASE_LO", tc.REG_BASE_LO), ("BASE_HI", tc.REG_BASE_HI), ("SIZE", tc.REG_SIZE),
                             ("HEAD", tc.REG_HEAD), ("TAIL", tc.REG_TAIL), ("ABORT", tc.REG_ABORT)):
            expected.add("reg R%d_%s" % (ring, name), source, "%x" % (base + offset))

    source = "thm_model"
    for name in ("DONE", "ABORTED", "DESC_ERR", "FETCH_ERR", "READ_ERR", "WRITE_ERR"):
        expected.add("status " + name, source, "%x" % getattr(thm_model, "ST_" + name))
    for index, name in enumerate(thm_model.BUFFERS):
        expected.add("buffer " + name, source, "%x" % index)
    expected.add("buffer count", source, "%x" % len(thm_model.BUFFERS))
    for name, value in (("chan", thm_model.CHAN_STRIDE), ("mf", thm_model.MF_STRIDE),
                        ("irc_chan", thm_model.IRC_CHAN_STRIDE), ("irc_mf", thm_model.IRC_MF_STRIDE)):
        expected.add("stride " + name, source, "%x" % value)
    for order, code in tc.QM_CODE.items():
        expected.add("qm %d" % order, "top_cases.QM_CODE", "%x" % code)

    # The model has no names for the pass codes, so they come from its
    # first-pass and feedback builders in top_cases.
    expected.add("pass first", "top_cases.first_pass", "0")
    expected.add("pass feedback", "top_cases.feedback", "1")

    expected.add("size white", "formats.WHITE_BYTES", "%x" % formats.WHITE_BYTES)
    expected.add("size cov_entries", "formats.cov_entries", "%x" % len(formats.cov_entries()))


# -----------------------------------------------------------------------------
# Descriptors and buffer layouts
# -----------------------------------------------------------------------------

def random_ranges(rng, count):
    edges = sorted(int(e) for e in rng.choice(thm_model.NPRB, size=2 * count, replace=False))
    return [(edges[2 * i], edges[2 * i + 1]) for i in range(count)]


def random_window(rng, mask):
    while True:
        first = int(rng.integers(0, 14))
        last = int(rng.integers(first, 14))
        data = [s for s in range(first, last + 1) if not mask >> s & 1]
        if 1 <= len(data) <= 12:
            return first, last


def random_bases(rng):
    return {name: int(rng.integers(0, 1 << 34)) * 64 for name in thm_model.BUFFERS}


def job_descriptor(rng, number, pass_, irc, edge=False):
    case = tc.Case(rng)
    if edge:
        orders = [8] * 8
        ranges = [(0, 0), (30, 40), (100, 100), (150, 151), (200, 210), (250, 260), (265, 270), (272, 272)]
        mask = tc.DMRS_2_11
        window = (0, 13)
        bases = {name: (0xFF << 32) | (0xFFFFFFC0 - 0x1000000 * index)
                 for index, name in enumerate(thm_model.BUFFERS)}
        tag = 0xFFFFFFFF
        floor = 0xFFFF
    else:
        nl = int(rng.integers(1, 9))
        orders = [ORDERS[int(rng.integers(0, 4))] for _ in range(nl)]
        ranges = random_ranges(rng, int(rng.integers(1, 9)))
        mask = MASKS[int(rng.integers(0, len(MASKS)))]
        window = random_window(rng, mask)
        bases = random_bases(rng)
        tag = int(rng.integers(0, 1 << 32))
        floor = int(rng.integers(1, 1 << 16))
    desc = case.descriptor(tag, pass_, orders, ranges, mask, window, bases, floor=floor, irc=irc)
    failures, plan = thm_model.check_descriptor(desc)
    if failures:
        raise SystemExit("header_check: descriptor %d fails the model's checks: %s" % (number, failures))
    if not edge and rng.random() < 0.5:
        for name in thm_model.BUFFERS:
            desc[name] = (desc[name][0], desc[name][1] + int(rng.integers(0, 1 << 20)))
    return desc, plan


def add_descriptor(expected, name, desc):
    nl = desc["nl"]
    mode = desc["irc"] | desc.get("prec", 0) << 1 | desc.get("norm", 0) << 2
    values = [desc["tag"], desc["pass"], mode, nl, len(desc["ranges"]), desc["floor"], desc["mask"],
              desc["first_sym"], desc["last_sym"]]
    values += [(desc["qm"] >> (2 * layer)) & 3 if layer < nl else 0 for layer in range(8)]
    for index in range(8):
        values += list(desc["ranges"][index]) if index < len(desc["ranges"]) else [0, 0]
    for buffer in thm_model.BUFFERS:
        values += list(desc[buffer])
    expected.record("desc %s %s" % (name, " ".join("%x" % v for v in values)))
    expected.add("desc " + name, "thm_model.encode_descriptor", hexwords(thm_model.encode_descriptor(desc)))


def add_layouts(expected, rng, name, desc, plan):
    _, _, rank = thm_model.serving(desc["mask"])
    tasks = plan["tasks"]
    for number in sorted(set(int(i) for i in rng.integers(0, len(tasks), size=3))):
        task = tasks[number]
        key = "%s.%d" % (name, number)
        symbol = task["symbols"][0]
        subcarrier = int(rng.integers(0, 12))
        layer = int(rng.integers(0, desc["nl"]))
        values = (task["irc"], task["occ"], task["prb"], rank[symbol], subcarrier, symbol,
                  12 * task["prb"] + subcarrier, layer)
        expected.record("layout %s %s" % (key, " ".join("%x" % v for v in values)))

        # Y and the columns of H as run_job and channel_columns address them
        y = 64 * (thm_model.NSC * symbol + 12 * task["prb"]) + 64 * subcarrier
        expected.add("y " + key, "thm_model.run_job", "%x" % y)
        expected.add("column " + key, "thm_model.channel_columns", "%x" % (64 * (layer + 1)))
        chan = task["chan_addr"] - desc["chan"][0]
        mf = task["mfa"] - desc["mf"][0]
        expected.add("chan " + key, "thm_model.plan_job", "%x" % chan)
        expected.add("mf " + key, "thm_model.plan_job", "%x" % (mf + 32 * subcarrier))
        if task["irc"]:
            expected.add("cov_at " + key, "thm_model.run_job", "%x" % (chan + formats.COV_OFFSET))
            expected.add("white_at " + key, "thm_model.plan_job", "%x" % (task["white_addr"] - desc["mf"][0]))


def add_n0(expected, rng, name):
    variance = 10.0 ** rng.uniform(-1, 14)
    mantissa, exponent = stimulus.encode_n0(variance, rng)
    expected.record("n0 %s %x %x" % (name, mantissa, exponent))
    # packed as Slot.write_channels writes the first word of a record
    expected.add("n0 " + name, "top_cases.Slot", "%x" % (mantissa | exponent << 16))


# -----------------------------------------------------------------------------
# IRC records
# -----------------------------------------------------------------------------

def add_covariance(expected, rng, name):
    r_re = rng.integers(-32768, 32768, size=(16, 16))
    r_im = rng.integers(-32768, 32768, size=(16, 16))
    r_re = np.triu(r_re) + np.triu(r_re, 1).T
    r_im = np.triu(r_im, 1) - np.triu(r_im, 1).T
    r_exp = int(rng.integers(0, 32))
    values = [r_exp]
    for i in range(16):
        for j in range(16):
            values += [int(r_re[i, j]) & 0xFFFF, int(r_im[i, j]) & 0xFFFF]
    expected.record("cov %s %s" % (name, " ".join("%x" % v for v in values)))
    record = bytes(formats.COV_OFFSET) + formats.pack_cov_record(r_re, r_im, r_exp)
    expected.add("cov " + name, "formats.pack_cov_record", hexwords(record))


def add_white(expected, rng, name):
    nl = int(rng.integers(1, 9))
    tt_re = rng.integers(-(1 << 23), 1 << 23, size=(8, 8))
    tt_im = rng.integers(-(1 << 23), 1 << 23, size=(8, 8))
    n0t = int(rng.integers(0, 1 << 24))
    bexp = int(rng.integers(0, 64))
    flag = int(rng.integers(0, 2))
    values = [nl, n0t, bexp, flag]
    for i in range(8):
        for j in range(8):
            values += [int(tt_re[i, j]) & 0xFFFFFFFF, int(tt_im[i, j]) & 0xFFFFFFFF]
    expected.record("white %s %s" % (name, " ".join("%x" % v for v in values)))
    record = formats.pack_white_record(tt_re, tt_im, n0t, bexp, flag, nl)
    expected.add("white " + name, "formats.pack_white_record", hexwords(record))


# -----------------------------------------------------------------------------
# Completion entries and statistics records
# -----------------------------------------------------------------------------

def add_completion(expected, rng, name, irc):
    sums = thm_model.JobSums()
    sums.tasks = int(rng.integers(0, 1 << 16))
    sums.flagged = int(rng.integers(0, sums.tasks + 1))
    sums.cov_flagged = int(rng.integers(0, sums.flagged + 1)) if irc else 0
    sums.unflagged = sums.tasks - sums.flagged
    sums.llr_sat = int(rng.integers(0, 1 << 32))
    sums.hhy_sat = int(rng.integers(0, 1 << 32))
    nl = int(rng.integers(1, 9))
    count = max(sums.unflagged, 1)
    sums.db_sum = [int(rng.integers(-32768, 32768)) * count if layer < nl else 0 for layer in range(8)]
    tag = int(rng.integers(0, 1 << 32))
    index = int(rng.integers(0, 1 << 16))
    ring = int(rng.integers(0, 2))
    status = int(rng.integers(0, 6))
    entry = thm_model.completion_entry(tag, index, ring, status, sums)
    words = [(entry >> (32 * i)) & 0xFFFFFFFF for i in range(16)]
    expected.record("cpl %s %s" % (name, " ".join("%x" % w for w in words)))
    fields = ["%x" % v for v in (tag, index, ring, status, sums.tasks, sums.flagged, sums.llr_sat, sums.hhy_sat)]
    fields += ["%d" % signed16(v) for v in sums.mean_db()]
    fields += ["%x" % sums.cov_flagged]
    expected.add("cpl " + name, "thm_model.completion_entry", " ".join(fields))


def add_statistics(expected, rng, name, irc):
    nl = int(rng.integers(1, 9))
    task = {"prb": int(rng.integers(0, thm_model.NPRB)), "occ": int(rng.integers(0, 4)),
            "nre": 12 * int(rng.integers(1, 13)), "nl": nl}
    flag = int(rng.random() < 0.3)
    solve = {"flag": flag, "cov_flag": int(irc and flag and rng.random() < 0.5), "bexp": int(rng.integers(0, 64)),
             "db": [int(rng.integers(-32768, 32768)) for _ in range(nl)]}
    llr_sat = int(rng.integers(0, 1 << 16))
    hhy_sat = int(rng.integers(0, 1 << 16))
    read_err = bool(rng.random() < 0.2)
    data = thm_model.stat_record(task, solve, llr_sat, hhy_sat, read_err)
    expected.record("stat %s %s" % (name, hexwords(data)))

    # SINR is zero at and above NL and on a flagged segment (section 6.3)
    sinr = [solve["db"][layer] if layer < nl and not flag else 0 for layer in range(8)]
    fields = ["%x" % v for v in (task["prb"], task["occ"], flag, int(read_err), solve["cov_flag"], task["nre"],
                                 solve["bexp"], llr_sat, hhy_sat)]
    fields += ["%d" % v for v in sinr]
    expected.add("stat " + name, "thm_model.stat_record", " ".join(fields))
    return len(data)


# -----------------------------------------------------------------------------
# Comparison
# -----------------------------------------------------------------------------

def build(args):
    rng = np.random.default_rng(args.seed)
    expected = Expected()
    names = add_chapter(expected, chapter_registers(CHAPTER))
    add_model_constants(expected, names)

    kinds = [(0, 0), (1, 0), (0, 1), (1, 1)]
    for number in range(args.jobs):
        pass_, irc = kinds[number % len(kinds)]
        desc, plan = job_descriptor(rng, number, pass_, irc, edge=number < len(kinds))
        name = "job%d" % number
        add_descriptor(expected, name, desc)
        add_layouts(expected, rng, name, desc, plan)
        if not pass_ and not irc:
            add_descriptor(expected, name + "p", dict(desc, prec=1, norm=number // len(kinds) % 2))
        add_n0(expected, rng, name)
        add_completion(expected, rng, name, irc)
        stat_bytes = add_statistics(expected, rng, name, irc)
        if irc:
            add_covariance(expected, rng, name)
            add_white(expected, rng, name)
        if number == 0:
            expected.add("size descriptor", "thm_model.encode_descriptor",
                         "%x" % len(thm_model.encode_descriptor(desc)))
            expected.add("size statistics", "thm_model.stat_record", "%x" % stat_bytes)
    # 16 words, as completion_entry packs them
    expected.add("size completion", "thm_model.completion_entry", "%x" % (16 * 4))
    return expected


def parse_output(text):
    found = {}
    problems = []
    records = None
    for line in text.splitlines():
        parts = line.split(None, 2)
        if len(parts) == 2 and parts[0] == "records":
            records = int(parts[1])
            continue
        if len(parts) < 3:
            problems.append("unparsed line: %r" % line)
            continue
        key = parts[0] + " " + parts[1]
        if key in found:
            problems.append("printed twice: %s" % key)
        found[key] = parts[2].strip()
    return found, records, problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--program", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=40)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    expected = build(args)
    os.makedirs(args.out, exist_ok=True)
    stdin = "".join(line + "\n" for line in expected.inputs)
    with open(os.path.join(args.out, "records_in.txt"), "w") as handle:
        handle.write(stdin)
    run = subprocess.run([args.program], input=stdin, capture_output=True, text=True)
    with open(os.path.join(args.out, "records_out.txt"), "w") as handle:
        handle.write(run.stdout)
    if run.returncode != 0:
        sys.stderr.write(run.stderr)
        raise SystemExit("header_check: %s exited with %d" % (args.program, run.returncode))

    found, records, problems = parse_output(run.stdout)
    if records != len(expected.inputs):
        problems.append("program read %s records of %d" % (records, len(expected.inputs)))

    compared = 0
    per_kind = {}
    for key, sources in sorted(expected.values.items()):
        if key not in found:
            problems.append("not in the header's output: %s" % key)
            continue
        for source, value in sources:
            compared += 1
            kind = key.split()[0]
            per_kind[kind] = per_kind.get(kind, 0) + 1
            if found[key] != value:
                problems.append("%s: header %s, %s %s" % (key, found[key], source, value))
    for key in sorted(set(found) - set(expected.values)):
        problems.append("nothing to compare with: %s %s" % (key, found[key]))

    print("compared %d values, %s" % (compared, ", ".join("%s %d" % item for item in sorted(per_kind.items()))))
    for problem in problems:
        print("FAIL " + problem)
    if compared == 0:
        print("FAIL nothing compared")
        sys.exit(1)
    if problems:
        print("header check failed: %d differences" % len(problems))
        sys.exit(1)
    print("header check passed")


if __name__ == "__main__":
    main()
