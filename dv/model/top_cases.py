# =============================================================================
# top_cases.py : top-level cases, register programs and expected writes
# =============================================================================

import copy
import os

import numpy as np

import ldl
import stimulus
import thm_model
from fixedpoint import hexfield

# -----------------------------------------------------------------------------
# Registers and memory map
# -----------------------------------------------------------------------------

REG_CTRL = 0x004
REG_RING = (0x040, 0x060)
REG_BASE_LO = 0x0
REG_BASE_HI = 0x4
REG_SIZE = 0x8
REG_TAIL = 0x10
REG_ABORT = 0x14
REG_C_BASE_LO = 0x080
REG_C_BASE_HI = 0x084
REG_C_SIZE = 0x088
REG_C_TAIL = 0x08C
REG_ERR = 0x00C
REG_IRQ_COUNT = 0x018
REG_IRQ_TIMER = 0x01C
REG_HEAD = 0xC

OP_WRITE = 0
OP_WAIT_CTAIL = 1
OP_IDLE = 2
OP_READ = 3
OP_RESET = 4
OP_HOLD = 8
OP_RELEASE = 9
OP_RELEASE_ABORT = 10

RING_BASE = (0x00_0001_0000, 0x00_0001_8000)
RING_SIZE = 32
CPL_BASE = 0x00_0002_0000
CPL_SIZE = 64
DATA_BASE = 0x01_0000_0000
REGION = 0x0100_0000

DMRS_2_11 = (1 << 2) | (1 << 11)
DMRS_2_3 = (1 << 2) | (1 << 3)
DMRS_4_OCC = (1 << 2) | (1 << 5) | (1 << 8) | (1 << 11)
DMRS_3_OCC = (1 << 2) | (1 << 7) | (1 << 11)

QM_CODE = {2: 0, 4: 1, 6: 2, 8: 3}


def qm_codes(orders):
    code = 0
    for layer, qm in enumerate(orders):
        code |= QM_CODE[qm] << (2 * layer)
    return code


# -----------------------------------------------------------------------------
# Slot: channels, symbols and samples of one scheduled allocation
# -----------------------------------------------------------------------------

class Slot:
    def __init__(self, rng, orders, prbs, mask, snr_db=25.0, spread_db=10.0, twin=False, gains_db=None):
        self.orders = list(orders)
        self.nl = len(orders)
        self.mask = mask
        runs, occasion, rank = thm_model.serving(mask)
        self.segments = {}
        self.index = {}
        self.samples = {}
        for occ in range(len(runs)):
            symbols = [s for s in range(14) if not mask >> s & 1 and occasion[s] == occ]
            for prb in prbs:
                if gains_db is None:
                    h = stimulus.rayleigh(rng, (), self.nl, spread_db)
                else:
                    h = stimulus.rayleigh(rng, (), self.nl, 0.0) * stimulus.layer_gains(gains_db)
                if twin and occ == 0 and prb == prbs[0]:
                    h[:, 1] = h[:, 0]
                h_re, h_im = stimulus.quantize(h)
                n0_mant, n0_exp = stimulus.encode_n0(stimulus.noise_variance(snr_db))
                self.segments[(occ, prb)] = (h_re, h_im, n0_mant, n0_exp)
                nre = 12 * len(symbols)
                index, _, y = stimulus.transmit(rng, h_re + 1j * h_im, self.orders, nre,
                                                n0_mant * 2.0 ** n0_exp)
                y_re, y_im = stimulus.quantize(y)
                for position in range(nre):
                    key = (symbols[position // 12], 12 * prb + position % 12)
                    self.index[key] = index[position]
                    self.samples[key] = (y_re[position], y_im[position])

    def write(self, memory, y_base, chan_base):
        self.write_samples(memory, y_base)
        self.write_channels(memory, chan_base)

    def write_samples(self, memory, y_base):
        for (symbol, subcarrier), (y_re, y_im) in self.samples.items():
            memory.write(y_base + 64 * (thm_model.NSC * symbol + subcarrier), complex_bytes(y_re, y_im))

    def write_channels(self, memory, chan_base):
        for (occ, prb), (h_re, h_im, n0_mant, n0_exp) in self.segments.items():
            record = bytearray(64 * (self.nl + 1))
            record[0:4] = (n0_mant | n0_exp << 16).to_bytes(4, "little")
            for layer in range(self.nl):
                record[64 * (layer + 1):64 * (layer + 2)] = complex_bytes(h_re[:, layer], h_im[:, layer])
            memory.write(chan_base + thm_model.CHAN_STRIDE * (thm_model.NPRB * occ + prb), bytes(record))

    def priors(self, rng, plan, sigma, saturated=False, saturated_layers=()):
        """Prior bytes of a feedback job in its LLR layout. saturated sets
        every layer's priors to the transmitted bits, saturated_layers only
        those of the layers listed."""
        out = bytearray()
        for task in plan["tasks"]:
            for position in range(task["nre"]):
                key = (task["symbols"][position // 12], 12 * task["prb"] + position % 12)
                for layer, qm in enumerate(self.orders):
                    bits = stimulus.symbol_bits(self.index[key][layer], qm)
                    llr = sigma ** 2 / 2 * (1 - 2 * bits) + sigma * rng.standard_normal(qm)
                    if saturated or layer in saturated_layers:
                        llr = 64.0 * (1 - 2 * bits)
                    values = np.clip(np.round(4 * llr), -127, 127).astype(np.int64)
                    out.extend(int(v) & 0xFF for v in values)
        return bytes(out)


def complex_bytes(re, im):
    values = np.empty(2 * len(re), dtype="<i2")
    values[0::2] = re
    values[1::2] = im
    return values.tobytes()


# -----------------------------------------------------------------------------
# Case builder
# -----------------------------------------------------------------------------

class Case:
    def __init__(self, rng):
        self.rng = rng
        self.memory = thm_model.Memory()
        self.program = []
        self.jobs = []
        self.next_index = [0, 0]
        self.next_region = 0
        self.faults = []
        self.rings_used = set()

    def region(self):
        base = DATA_BASE + REGION * self.next_region
        self.next_region += 1
        return base

    def descriptor(self, tag, pass_, orders, ranges, mask, window, bases, floor=256, sizes=None, nl=None, irc=0):
        desc = {"tag": tag, "pass": pass_, "irc": irc, "nl": len(orders) if nl is None else nl, "floor": floor,
                "qm": qm_codes(orders), "mask": mask, "first_sym": window[0], "last_sym": window[1],
                "ranges": list(ranges)}
        for name in thm_model.BUFFERS:
            desc[name] = (bases[name], 1 << 30)
        if sizes is None:
            failures, plan = thm_model.check_descriptor(desc)
            need = plan["need"] if plan else dict.fromkeys(thm_model.BUFFERS, 0)
            for name in thm_model.BUFFERS:
                desc[name] = (bases[name], need[name])
        else:
            for name in thm_model.BUFFERS:
                desc[name] = (bases[name], sizes[name])
        return desc

    def submit(self, ring, desc):
        index = self.next_index[ring]
        self.next_index[ring] += 1
        self.memory.write(RING_BASE[ring] + 128 * index, thm_model.encode_descriptor(desc))
        self.jobs.append((ring, index))
        self.rings_used.add(ring)
        return index

    def setup(self):
        self.write(REG_C_BASE_LO, CPL_BASE & 0xFFFFFFFF)
        self.write(REG_C_BASE_HI, CPL_BASE >> 32)
        self.write(REG_C_SIZE, CPL_SIZE)
        for ring in (0, 1):
            self.write(REG_RING[ring] + REG_BASE_LO, RING_BASE[ring] & 0xFFFFFFFF)
            self.write(REG_RING[ring] + REG_BASE_HI, RING_BASE[ring] >> 32)
            self.write(REG_RING[ring] + REG_SIZE, RING_SIZE)
        self.write(REG_CTRL, 3)

    def write(self, address, data):
        self.program.append((OP_WRITE, address, data))

    def doorbell(self, ring):
        self.write(REG_RING[ring] + REG_TAIL, self.next_index[ring])

    def wait_completions(self, count):
        self.program.append((OP_WAIT_CTAIL, REG_C_TAIL, count))

    def idle(self, cycles):
        self.program.append((OP_IDLE, 0, cycles))

    def read(self, address, data):
        self.program.append((OP_READ, address, data))

    def reset(self, cycles):
        self.program.append((OP_RESET, 0, cycles))

    def hold_responses(self):
        self.program.append((OP_HOLD, 0, 0))

    def release_responses(self, ring, offset=None):
        if offset is None:
            self.program.append((OP_RELEASE, REG_RING[ring] + REG_ABORT, 0))
        else:
            self.program.append((OP_RELEASE_ABORT, REG_RING[ring] + REG_ABORT, offset & 0xFFFFFFFF))

    def finish(self):
        for ring in sorted(self.rings_used):
            self.read(REG_RING[ring] + REG_HEAD, self.next_index[ring])
        self.read(REG_ERR, 0)


def job_bases(case):
    base = case.region()
    return {"y": base, "chan": base + 0x0040_0000, "mf": base + 0x0050_0000,
            "prior": base + 0x00A0_0000, "llr": base + 0x00C0_0000, "stat": base + 0x00F0_0000}


def first_pass(case, ring, tag, slot, ranges, window=(0, 13), bases=None, irc=0):
    bases = bases or job_bases(case)
    slot.write(case.memory, bases["y"], bases["chan"])
    desc = case.descriptor(tag, 0, slot.orders, ranges, slot.mask, window, bases, irc=irc)
    case.submit(ring, desc)
    return bases


def feedback(case, ring, tag, slot, ranges, bases, window=(0, 13), sigma=2.0, floor=256, saturated=False,
             irc=0, saturated_layers=()):
    desc = case.descriptor(tag, 1, slot.orders, ranges, slot.mask, window, bases, floor=floor, irc=irc)
    plan = thm_model.plan_job(desc)
    case.memory.write(bases["prior"], slot.priors(case.rng, plan, sigma, saturated, saturated_layers))
    case.submit(ring, desc)


def prbs_of(ranges):
    return [prb for first, last in ranges for prb in range(first, last + 1)]


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

def case_single_qpsk(case):
    ranges = [(0, 3)]
    slot = Slot(case.rng, [2], prbs_of(ranges), DMRS_2_11)
    first_pass(case, 0, 0x51000001, slot, ranges)
    case.doorbell(0)
    case.wait_completions(1)


def full_256qam(case, ranges):
    slot = Slot(case.rng, [8] * 8, prbs_of(ranges), DMRS_2_11, snr_db=30.0, spread_db=6.0)
    first_pass(case, 0, 0x25600001, slot, ranges)
    case.doorbell(0)
    case.wait_completions(1)


def case_full_256qam(case):
    full_256qam(case, [(0, 272)])


def case_full_256qam_small(case):
    full_256qam(case, [(0, 3)])


def case_mixed_noncontig(case):
    ranges_a = [(5, 7), (20, 21), (100, 100), (270, 272)]
    ranges_b = [(8, 9), (40, 43), (150, 151)]
    slot_a = Slot(case.rng, [2, 8, 2, 8], prbs_of(ranges_a), DMRS_2_11, snr_db=28.0)
    slot_b = Slot(case.rng, [4, 6, 8], prbs_of(ranges_b), DMRS_2_11, snr_db=28.0)
    first_pass(case, 0, 0x3E000001, slot_a, ranges_a)
    first_pass(case, 1, 0x3E000002, slot_b, ranges_b)
    case.doorbell(0)
    case.doorbell(1)
    case.wait_completions(2)


def occasions(case, mask, windows):
    ranges = [(30, 33)]
    slot = Slot(case.rng, [4, 4], prbs_of(ranges), mask)
    bases = job_bases(case)
    slot.write(case.memory, bases["y"], bases["chan"])
    for number, window in enumerate(windows):
        job = dict(bases)
        job["mf"] = bases["mf"] + 0x0010_0000 * number
        job["llr"] = bases["llr"] + 0x0008_0000 * number
        job["stat"] = bases["stat"] + 0x0001_0000 * number
        desc = case.descriptor(0x0CC00000 + number, 0, slot.orders, ranges, mask, window, job)
        case.submit(0, desc)
    case.doorbell(0)
    case.wait_completions(len(windows))


def case_occasions_1(case):
    occasions(case, DMRS_2_3, [(0, 13), (4, 9)])


def case_occasions_2(case):
    occasions(case, DMRS_2_11, [(0, 13), (5, 8)])


def case_occasions_4(case):
    occasions(case, DMRS_4_OCC, [(0, 13), (3, 9)])


def case_feedback(case, saturated=False, window=(0, 13), sigma=2.0):
    ranges = [(10, 15)]
    slot = Slot(case.rng, [4, 8, 2, 6], prbs_of(ranges), DMRS_2_11, snr_db=22.0)
    bases = first_pass(case, 0, 0xFB000001, slot, ranges)
    case.doorbell(0)
    case.wait_completions(1)
    feedback(case, 0, 0xFB000002, slot, [(10, 12), (14, 15)], bases, window=window, sigma=sigma,
             saturated=saturated, floor=256)
    case.doorbell(0)
    case.wait_completions(2)


def case_feedback_small(case):
    case_feedback(case)


def case_feedback_window(case):
    case_feedback(case, window=(3, 9))


def case_feedback_saturated(case):
    case_feedback(case, saturated=True)


# QPSK and 256-QAM layers 20 dB apart in power on four separate PRB ranges,
# then a feedback pass over the same PRBs with the weakest layer's priors
# saturated and a VAR_FLOOR of 1, which gives that layer its smallest beta
SPREAD_ORDERS = (8, 2, 2, 8)
SPREAD_GAINS_DB = (10.0, -10.0, 3.0, -4.0)
SPREAD_SATURATED = 1


def case_spread_20(case):
    ranges = [(4, 5), (61, 63), (150, 150), (271, 272)]
    slot = Slot(case.rng, SPREAD_ORDERS, prbs_of(ranges), DMRS_2_11, snr_db=28.0, gains_db=SPREAD_GAINS_DB)
    bases = first_pass(case, 0, 0x5D000001, slot, ranges)
    case.doorbell(0)
    case.wait_completions(1)
    feedback(case, 0, 0x5D000002, slot, ranges, bases, sigma=2.0, floor=1, saturated_layers=(SPREAD_SATURATED,))
    case.doorbell(0)
    case.wait_completions(2)
    check_spread(case)


def check_spread(case):
    """The case tests the layer exponents only if the model balances the
    layers: no task flagged or clamped, first-pass layer exponents at least
    2 apart in every task and 3 apart in half of them or more, and in the
    feedback pass the saturated layer's exponent at least 2 below its
    first-pass one and its beta below 0.05. The fading of a segment can
    bring its layers closer than 20 dB, so 3 apart is not asked of every
    task."""
    memory = copy.deepcopy(case.memory)
    first, again = [thm_model.run_job(memory, 0, index, RING_BASE[0] + 128 * index, [0]) for index in (0, 1)]
    nl = len(SPREAD_ORDERS)
    problems = set()
    wide = 0
    for before, after in zip(first["tasks"], again["tasks"]):
        for entry in (before, after):
            if entry["ldl"]["flag"] or ldl.DB_CLAMPED in entry["ldl"]["db"][:nl]:
                problems.add("a flagged or clamped task")
        exponents = before["ldl"]["pset"]["u"][:nl]
        if max(exponents) - min(exponents) < 2:
            problems.add("first-pass exponents %s" % exponents)
        wide += max(exponents) - min(exponents) >= 3
        drop = exponents[SPREAD_SATURATED] - after["ldl"]["pset"]["u"][SPREAD_SATURATED]
        if drop < 2 or after["ldl"]["beta"][SPREAD_SATURATED] >= 0.05 * ldl.BETA_ONE:
            problems.add("a saturated layer whose exponent drops by %d" % drop)
    if 2 * wide < len(first["tasks"]):
        problems.add("first-pass exponents 3 apart in %d of %d tasks" % (wide, len(first["tasks"])))
    if len(first["tasks"]) != len(again["tasks"]) or problems:
        raise SystemExit("spread_20: the model gives %s" % "; ".join(sorted(problems) or ["jobs of other lengths"]))


def previous_slot(case, ranges, slot, irc=0):
    """First pass of an earlier slot, run by the model alone, so that its
    matched-filter store is in memory before the case starts."""
    bases = job_bases(case)
    slot.write(case.memory, bases["y"], bases["chan"])
    desc = case.descriptor(0x5E000000, 0, slot.orders, ranges, slot.mask, (0, 13), bases, irc=irc)
    scratch = bases["stat"] + 0x0008_0000
    case.memory.write(scratch, thm_model.encode_descriptor(desc))
    thm_model.run_job(case.memory, 0, 0, scratch, [0])
    return bases


def case_reference_slot(case):
    ranges = [(0, 272)]
    previous = Slot(case.rng, [8] * 8, prbs_of(ranges), DMRS_2_11, snr_db=30.0, spread_db=6.0)
    previous_bases = previous_slot(case, ranges, previous)
    current = Slot(case.rng, [8] * 8, prbs_of(ranges), DMRS_2_11, snr_db=30.0, spread_db=6.0)
    first_pass(case, 0, 0x5E000001, current, ranges)
    feedback(case, 1, 0x5E000002, previous, [(0, 136)], previous_bases, sigma=3.0, floor=256)
    case.doorbell(0)
    case.doorbell(1)
    case.wait_completions(2)


def case_feedback_only(case):
    ranges = [(0, 19)]
    previous = Slot(case.rng, [8] * 8, prbs_of(ranges), DMRS_2_11, snr_db=30.0, spread_db=6.0)
    previous_bases = previous_slot(case, ranges, previous)
    feedback(case, 1, 0x5E000003, previous, ranges, previous_bases, sigma=3.0, floor=256)
    case.doorbell(1)
    case.wait_completions(1)


def case_abort_feedback(case):
    ranges = [(0, 39)]
    slot_a = Slot(case.rng, [6, 6, 6, 6], prbs_of(ranges), DMRS_2_11)
    slot_b = Slot(case.rng, [6, 6, 6, 6], prbs_of(ranges), DMRS_2_11)
    bases_a = first_pass(case, 0, 0xAB000001, slot_a, ranges)
    case.doorbell(0)
    case.wait_completions(1)
    feedback(case, 0, 0xAB000002, slot_a, ranges, bases_a)
    feedback(case, 0, 0xAB000003, slot_a, ranges, bases_a)
    first_pass(case, 1, 0xAB000004, slot_b, ranges)
    case.doorbell(0)
    case.doorbell(1)
    case.idle(6000)
    case.write(REG_RING[0] + REG_ABORT, 1)
    case.wait_completions(4)
    case.read(REG_RING[0] + REG_ABORT, 0)


def case_read_err(case):
    ranges = [(50, 57)]
    slot = Slot(case.rng, [4, 4], prbs_of(ranges), DMRS_2_11)
    bases = first_pass(case, 0, 0xEE000001, slot, ranges)
    case.faults.append((1, bases["chan"] + thm_model.CHAN_STRIDE * 52 + 64))
    case.doorbell(0)
    case.wait_completions(1)


def case_desc_errors(case):
    ranges = [(60, 61)]
    slot = Slot(case.rng, [2, 4], prbs_of(ranges), DMRS_2_11)
    good = job_bases(case)
    slot.write(case.memory, good["y"], good["chan"])
    tag = [0xDE000000]

    def submit(pass_=0, orders=(2, 4), job_ranges=ranges, mask=DMRS_2_11, window=(0, 13), nl=None,
               floor=256, change=None):
        tag[0] += 1
        desc = case.descriptor(tag[0], pass_, orders, job_ranges, mask, window, good, floor=floor, nl=nl)
        if change:
            name, base_delta, size_delta = change
            base, size = desc[name]
            desc[name] = (base + base_delta, size + size_delta)
        case.submit(0, desc)

    submit(nl=0)
    submit(nl=9)
    submit(job_ranges=[(61, 60)])
    submit(job_ranges=[(270, 273)])
    submit(job_ranges=[(60, 61), (61, 62)])
    submit(job_ranges=[(60, 61), (50, 52)])
    submit(window=(9, 4))
    submit(window=(0, 14))
    submit(mask=0)
    submit(mask=0b10101010101, window=(0, 13))
    submit(window=(2, 2))
    submit(mask=1 << 0, window=(0, 13))
    for name in ("y", "chan", "mf", "llr", "stat"):
        submit(change=(name, 32, 0))
        submit(change=(name, 0, -1))
    submit(pass_=1, change=("prior", 16, 0))
    submit(pass_=1, change=("prior", 0, -1))
    submit(pass_=1, floor=0)
    # unused buffers are not checked: these two run
    submit(change=("prior", 8, -100))
    submit()
    case.doorbell(0)
    case.wait_completions(case.next_index[0])


# IRC descriptors that fail on the IRC strides or on a buffer that their
# pass uses, none of which reaches the data path. Each size is one byte
# short of the IRC need, and the CHAN size of the first two covers the need
# of the same job without IRC. A good job without IRC closes the ring.
def case_irc_desc_buffers(case):
    ranges = [(60, 61), (100, 100)]
    slot = Slot(case.rng, [2, 4], prbs_of(ranges), DMRS_2_11)
    good = job_bases(case)
    slot.write(case.memory, good["y"], good["chan"])
    tag = [0x1C000000]

    def submit(pass_, change=None, irc=1, floor=256):
        tag[0] += 1
        desc = case.descriptor(tag[0], pass_, (2, 4), ranges, DMRS_2_11, (0, 13), good, floor=floor, irc=irc)
        for name, base_delta, size_delta in change or []:
            base, size = desc[name]
            desc[name] = (base + base_delta, 0 if size_delta is None else size + size_delta)
        case.submit(0, desc)
        return desc

    plain = case.descriptor(0, 0, (2, 4), ranges, DMRS_2_11, (0, 13), good)
    irc = case.descriptor(0, 0, (2, 4), ranges, DMRS_2_11, (0, 13), good, irc=1)
    assert irc["chan"][1] - 1 >= plain["chan"][1] and irc["mf"][1] - 1 >= plain["mf"][1]
    submit(0, [("chan", 0, -1)])
    submit(0, [("chan", 0, plain["chan"][1] - irc["chan"][1])])
    submit(0, [("mf", 0, -1)])
    submit(0, [("chan", 32, 0)])
    submit(1, [("mf", 0, -1), ("chan", 8, None)])
    submit(1, [("mf", 16, 0)])
    submit(1, [("prior", 0, -1)])
    submit(1, [("chan", 8, None)], floor=0)
    submit(0, irc=0)
    case.doorbell(0)
    case.wait_completions(case.next_index[0])


def case_reset_rerun(case):
    ranges = [(0, 7)]
    slot = Slot(case.rng, [8] * 8, prbs_of(ranges), DMRS_2_11, snr_db=30.0, spread_db=6.0)
    first_pass(case, 0, 0x2E000001, slot, ranges)
    case.doorbell(0)
    case.idle(3000)
    case.reset(16)
    case.setup()
    case.doorbell(0)
    case.wait_completions(1)


# Each modulation on each layer index, 5 to 8 layers, 1 to 8 PRB ranges and
# 1 to 4 occasions, and a segment with two equal channel columns at 40 dB.
# A feedback job of two 256-QAM layers over symbols 0 to 5 then reads 960
# prior bytes per task, a 15-beat burst, and 30 beats of H^H y, 16 and 14.
def case_job_mix(case):
    orders = [2, 4, 6, 8]
    jobs = [(0, 8, 0, 8, DMRS_2_3, False), (0, 8, 1, 7, DMRS_2_11, False),
            (0, 8, 2, 6, DMRS_3_OCC, False), (0, 8, 3, 5, DMRS_4_OCC, False),
            (1, 5, 0, 1, DMRS_3_OCC, False), (1, 6, 1, 2, DMRS_2_3, False),
            (1, 7, 2, 3, DMRS_2_11, True)]
    for number, (ring, nl, shift, count, mask, twin) in enumerate(jobs):
        ranges = [(20 * number + 2 * r, 20 * number + 2 * r) for r in range(count)]
        layers = [orders[(layer + shift) % 4] for layer in range(nl)]
        slot = Slot(case.rng, layers, prbs_of(ranges), mask, snr_db=40.0 if twin else 28.0, twin=twin)
        first_pass(case, ring, 0x3A000000 + number, slot, ranges)
    ranges = [(200, 201)]
    slot = Slot(case.rng, [8, 8], prbs_of(ranges), DMRS_2_11)
    bases = first_pass(case, 1, 0x3A000010, slot, ranges)
    case.doorbell(0)
    case.doorbell(1)
    case.wait_completions(len(jobs) + 1)
    feedback(case, 1, 0x3A000011, slot, ranges, bases, window=(0, 5))
    case.doorbell(1)
    case.wait_completions(len(jobs) + 2)


# A failed read on each stream: a descriptor beat and a sample beat on ring
# 1, and on ring 0 a prior beat of one feedback job and a matched-filter
# beat of another. The two feedback jobs read different PRBs of one first
# pass, so each meets only its own fault.
def case_read_err_streams(case):
    slot_y = Slot(case.rng, [4, 2], [70, 71, 72], DMRS_2_11)
    case.faults.append((1, RING_BASE[1] + 64))
    case.submit(1, case.descriptor(0xEF000001, 0, [2], [(60, 61)], DMRS_2_11, (0, 13), job_bases(case)))
    bases_y = first_pass(case, 1, 0xEF000002, slot_y, [(70, 72)])
    case.faults.append((1, bases_y["y"] + 64 * (thm_model.NSC * 4 + 12 * 71 + 3)))

    ranges = [(80, 83)]
    slot = Slot(case.rng, [4, 6], prbs_of(ranges), DMRS_2_11)
    bases = first_pass(case, 0, 0xEF000003, slot, ranges)
    case.doorbell(1)
    case.doorbell(0)
    case.wait_completions(3)

    feedback(case, 0, 0xEF000004, slot, [(80, 81)], bases)
    second = dict(bases)
    second["prior"] = bases["prior"] + 0x0010_0000
    second["llr"] = bases["llr"] + 0x0010_0000
    second["stat"] = bases["stat"] + 0x0001_0000
    feedback(case, 0, 0xEF000005, slot, [(82, 83)], second)
    case.faults.append((1, bases["prior"] + 64 * 20))
    case.faults.append((1, bases["mf"] + thm_model.MF_STRIDE * 83 + 64 * 5))
    case.doorbell(0)
    case.wait_completions(5)


# Aborts of an idle ring, of a ring whose first descriptor is being read with
# two more queued, and of a ring with tasks in flight
def case_abort_modes(case):
    case.write(REG_RING[1] + REG_ABORT, 1)
    case.read(REG_RING[1] + REG_ABORT, 0)

    ranges = [(100, 103)]
    slot = Slot(case.rng, [4, 4], prbs_of(ranges), DMRS_2_11)
    bases = job_bases(case)
    slot.write(case.memory, bases["y"], bases["chan"])
    for number in range(6):
        job = dict(bases)
        job["mf"] = bases["mf"] + 0x0008_0000 * number
        job["llr"] = bases["llr"] + 0x0004_0000 * number
        job["stat"] = bases["stat"] + 0x0001_0000 * number
        case.submit(0, case.descriptor(0xAB100000 + number, 0, slot.orders, ranges, slot.mask, (0, 13), job))
        if number == 3:
            case.write(REG_RING[0] + REG_TAIL, 4)
            case.idle(20)
            case.write(REG_RING[0] + REG_ABORT, 1)
            case.wait_completions(4)
            case.read(REG_RING[0] + REG_ABORT, 0)
    case.doorbell(0)
    case.idle(2500)
    case.write(REG_RING[0] + REG_ABORT, 1)
    case.wait_completions(6)
    case.read(REG_RING[0] + REG_ABORT, 0)

    # Two jobs rung on the idle ring and aborted 0, 2 or 4 idle cycles after
    # the doorbell, so that the abort write can come after the first
    # descriptor's read has begun and before its AR reaches the port
    for gap in (0, 2, 4):
        for number in range(2):
            case.submit(0, case.descriptor(0xAB200000 + 16 * gap + number, 0, slot.orders, ranges, slot.mask,
                                           (0, 13), bases))
        case.doorbell(0)
        if gap:
            case.idle(gap)
        case.write(REG_RING[0] + REG_ABORT, 1)
        case.wait_completions(len(case.jobs))
        case.read(REG_RING[0] + REG_ABORT, 0)


# Interrupt coalescing with a threshold of two and a timer stepped from 8
# to 21 cycles. Each round aborts four queued descriptors, whose entries are
# written some 15 cycles apart, so that the count, the timer and both
# together raise the interrupt.
def case_irq_coalesce(case):
    ranges = [(120, 121)]
    slot = Slot(case.rng, [2, 2], prbs_of(ranges), DMRS_2_11)
    bases = job_bases(case)
    slot.write(case.memory, bases["y"], bases["chan"])
    case.write(REG_IRQ_COUNT, 2)
    for timer in range(8, 22):
        ring = timer % 2
        case.write(REG_IRQ_TIMER, timer)
        for _ in range(4):
            tag = 0x1C000000 | ring << 8 | case.next_index[ring]
            case.submit(ring, case.descriptor(tag, 0, slot.orders, ranges, slot.mask, (0, 13), bases))
        case.doorbell(ring)
        case.idle(20)
        case.write(REG_RING[ring] + REG_ABORT, 1)
        case.wait_completions(len(case.jobs))
        case.read(REG_RING[ring] + REG_ABORT, 0)
    case.write(REG_IRQ_TIMER, 0)
    case.write(REG_IRQ_COUNT, 1)

# One job at a time on ring 0, its write responses held until it has
# written every beat. The first round measures how long after the release
# the entry is presented, and each later round writes R0_ABORT on one
# cycle from 6 before to 4 after that presentation.
ABORT_OFFSETS = range(-6, 5)


def case_abort_bound(case):
    ranges = [(10, 10)]
    slot = Slot(case.rng, [2], prbs_of(ranges), DMRS_2_3)
    bases = job_bases(case)
    slot.write(case.memory, bases["y"], bases["chan"])
    for number, offset in enumerate([None] + list(ABORT_OFFSETS)):
        job = dict(bases)
        job["mf"] = bases["mf"] + 0x0004_0000 * number
        job["llr"] = bases["llr"] + 0x0001_0000 * number
        job["stat"] = bases["stat"] + 0x0001_0000 * number
        case.submit(0, case.descriptor(0xAB200000 + number, 0, slot.orders, ranges, slot.mask, (4, 6), job))
        case.hold_responses()
        case.doorbell(0)
        case.release_responses(0, offset)
        case.wait_completions(len(case.jobs))
        if offset is not None:
            case.read(REG_RING[0] + REG_ABORT, 0)


CASES = {
    "single_qpsk": case_single_qpsk,
    "full_256qam": case_full_256qam,
    "full_256qam_small": case_full_256qam_small,
    "mixed_noncontig": case_mixed_noncontig,
    "occasions_1": case_occasions_1,
    "occasions_2": case_occasions_2,
    "occasions_4": case_occasions_4,
    "desc_errors": case_desc_errors,
    "irc_desc_buffers": case_irc_desc_buffers,
    "feedback_small": case_feedback_small,
    "feedback_window": case_feedback_window,
    "feedback_saturated": case_feedback_saturated,
    "spread_20": case_spread_20,
    "reference_slot": case_reference_slot,
    "feedback_only": case_feedback_only,
    "abort_feedback": case_abort_feedback,
    "read_err": case_read_err,
    "reset_rerun": case_reset_rerun,
    "job_mix": case_job_mix,
    "read_err_streams": case_read_err_streams,
    "abort_modes": case_abort_modes,
    "irq_coalesce": case_irq_coalesce,
    "abort_bound": case_abort_bound,
}


# -----------------------------------------------------------------------------
# Run the model and write the files
# -----------------------------------------------------------------------------

def generate(args, rng):
    if args.case not in CASES:
        raise SystemExit("unknown top case %s, expected one of %s" % (args.case, ", ".join(CASES)))
    case = Case(rng)
    case.setup()
    CASES[args.case](case)
    case.finish()

    image = sorted(case.memory.beats.items())
    model_memory = thm_model.Memory(read_faults=[address for kind, address in case.faults if kind == 1])
    for address, content in image:
        model_memory.beats[address] = bytearray(content)
    counter = [0]
    jobs = [thm_model.run_job(model_memory, ring, index, RING_BASE[ring] + 128 * index, counter)
            for ring, index in case.jobs]

    write_image(args.out, case)
    write_expected(args.out, jobs)
    summary(jobs, args)


def write_image(out, case):
    """Memory image, register program and read faults of a case."""
    image = sorted(case.memory.beats.items())
    with open(os.path.join(out, "top_mem.txt"), "w") as handle:
        handle.write("%x\n" % len(image))
        for address, content in image:
            handle.write("%s %s\n" % (hexfield(address, 40), hexfield(int.from_bytes(content, "little"), 512)))
    with open(os.path.join(out, "top_regs.txt"), "w") as handle:
        handle.write("%x\n" % len(case.program))
        for op, address, data in case.program:
            handle.write("%x %s %s\n" % (op, hexfield(address, 12), hexfield(data, 32)))
    with open(os.path.join(out, "top_faults.txt"), "w") as handle:
        handle.write("%x\n" % len(case.faults))
        for kind, address in case.faults:
            handle.write("%x %s\n" % (kind, hexfield(address, 40)))


def write_expected(out, jobs):
    """Expected writes and entries of the jobs, and their cover-point facts."""
    with open(os.path.join(out, "top_exp.txt"), "w") as handle:
        handle.write("%x\n" % len(jobs))
        for job in jobs:
            handle.write("%x %s %s\n" % (job["ring"], hexfield(job["index"], 16), hexfield(len(job["tasks"]), 16)))
            for entry, part in zip(job["tasks"], job["parts"]):
                handle.write("%s %s\n" % (hexfield(len(entry["writes"]), 16), hexfield(part, 512)))
                for address, value, mask in entry["writes"]:
                    handle.write("%s %s %s\n" % (hexfield(address, 40), hexfield(value, 512), hexfield(mask, 64)))
            handle.write(hexfield(job["cpl"], 512) + "\n")
    with open(os.path.join(out, "top_cover.txt"), "w") as handle:
        handle.write("%x\n" % len(jobs))
        for job in jobs:
            saturated, floored = cover_facts(job)
            handle.write("%x %s %x %s\n" % (job["ring"], hexfield(job["index"], 16), saturated, hexfield(floored, 16)))
    write_irc_cover(out, jobs)


# -----------------------------------------------------------------------------
# IRC cover facts
# -----------------------------------------------------------------------------

MODE_FIRST = 0
MODE_FEEDBACK = 1
MODE_IRC_FIRST = 2
MODE_IRC_FEEDBACK = 3
MODE_PRECODER = 4

STEP_FETCH = 0
STEP_COVARIANCE = 1
STEP_LOAD = 2
STEP_WHITEN = 3
STEP_FACTOR = 4
STEP_FILTER = 5
STEP_SOLVE = 6
STEP_DEMAP = 7
STEP_PACK = 8

# Steps that a task of each mode runs. A flagged covariance or segment runs
# them all too, with zero data.
MODE_STEPS = {
    MODE_FIRST: (STEP_FETCH, STEP_LOAD, STEP_FACTOR, STEP_FILTER, STEP_SOLVE, STEP_DEMAP, STEP_PACK),
    MODE_FEEDBACK: (STEP_FETCH, STEP_LOAD, STEP_FACTOR, STEP_SOLVE, STEP_DEMAP, STEP_PACK),
    MODE_IRC_FIRST: (STEP_FETCH, STEP_COVARIANCE, STEP_LOAD, STEP_WHITEN, STEP_FACTOR, STEP_FILTER,
                     STEP_SOLVE, STEP_DEMAP, STEP_PACK),
    MODE_IRC_FEEDBACK: (STEP_FETCH, STEP_FACTOR, STEP_SOLVE, STEP_DEMAP, STEP_PACK),
    MODE_PRECODER: (STEP_FETCH, STEP_LOAD, STEP_FACTOR, STEP_FILTER, STEP_SOLVE, STEP_DEMAP, STEP_PACK),
}


def job_mode(desc):
    if desc.get("prec"):
        return MODE_PRECODER
    return 2 * int(bool(desc.get("irc"))) + desc["pass"]


def irc_cover_facts(job):
    """Mode, step mask, covariance-flagged tasks, tasks with a failed COV
    beat and feedback tasks with a failed whitened Gram record."""
    if "desc" not in job:
        return 0, 0, 0, 0, 0
    mode = job_mode(job["desc"])
    steps = sum(1 << step for step in MODE_STEPS[mode]) if job["tasks"] else 0
    tasks = job["tasks"]
    return (mode, steps, sum(entry["solve"]["cov_flag"] for entry in tasks),
            sum(bool(entry["cov_failed"]) for entry in tasks), sum(bool(entry["record_failed"]) for entry in tasks))


def write_irc_cover(out, jobs):
    with open(os.path.join(out, "top_irc_cover.txt"), "w") as handle:
        handle.write("%x\n" % len(jobs))
        for job in jobs:
            mode, steps, cov_flagged, cov_err, record_err = irc_cover_facts(job)
            handle.write("%x %s %x %s %s %s %s\n" % (job["ring"], hexfield(job["index"], 16), mode, hexfield(steps, 16),
                                                  hexfield(cov_flagged, 16), hexfield(cov_err, 16),
                                                  hexfield(record_err, 16)))


def cover_facts(job):
    """Whether every prior byte of a feedback job is 127 in magnitude, and
    how many of its tasks have a layer variance at the job's floor."""
    tasks = job["tasks"]
    if not tasks or job["desc"]["pass"] == 0:
        return 0, 0
    saturated = all(np.all(np.abs(entry["priors"]) == 127) for entry in tasks)
    floor = job["desc"]["floor"]
    floored = sum(bool(np.any(entry["variance"] == floor)) for entry in tasks)
    return int(saturated), floored


STATUS_NAMES = ("DONE", "ABORTED", "DESC_ERR", "FETCH_ERR", "READ_ERR", "WRITE_ERR")


def summary(jobs, args):
    for job in jobs:
        detail = ",".join(job.get("failures", [])) if job["status"] == thm_model.ST_DESC_ERR else ""
        flagged = sum(entry["solve"]["flag"] for entry in job["tasks"])
        print("ring %d index %2d %-9s tasks %4d flagged %3d %s" % (
            job["ring"], job["index"], STATUS_NAMES[job["status"]], len(job["tasks"]), flagged, detail))
