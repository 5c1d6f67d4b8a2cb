# =============================================================================
# irc_cases.py : top-level cases of interference rejection combining
# =============================================================================

import copy

import numpy as np

import irc
import stimulus
import thm_model
import top_cases as tc
from formats import COV_OFFSET, pack_cov_record

# A dB figure of the statistics record is s7.8
DB_LSB = 1.0 / 256


# -----------------------------------------------------------------------------
# Slot with interference and covariance records
# -----------------------------------------------------------------------------

class IrcSlot(tc.Slot):
    """A slot whose samples carry interfering streams besides the noise,
    with the covariance R of each segment in its channel record. kind
    "white" has no interferer (R = N0 I) and "singular" no noise, so R
    has the rank of the interferer count."""

    def __init__(self, rng, orders, prbs, mask, snr_db=25.0, spread_db=10.0, interferers=4, inr_db=10.0,
                 kind="normal", h_scale=1.0, edges=()):
        self.orders = list(orders)
        self.nl = len(orders)
        self.mask = mask
        self.segments = {}
        self.covariances = {}
        self.index = {}
        self.samples = {}
        count = 0 if kind == "white" else interferers
        runs, occasion, _ = thm_model.serving(mask)
        for occ in range(len(runs)):
            symbols = [s for s in range(14) if not mask >> s & 1 and occasion[s] == occ]
            for prb in prbs:
                h = stimulus.rayleigh(rng, (), self.nl, spread_db) * h_scale
                h_re, h_im = stimulus.quantize(h)
                if edges:
                    plant_edge(rng, h_re, h_im, edges[len(self.segments) % len(edges)],
                               len(self.segments) % self.nl)
                n0_mant, n0_exp = stimulus.encode_n0(stimulus.noise_variance(snr_db) * h_scale ** 2)
                n0 = n0_mant * 2.0 ** n0_exp
                noise = 0.0 if kind == "singular" else n0
                g = stimulus.interferers(rng, (), count, inr_db, n0)
                r_re, r_im, r_exp = stimulus.encode_covariance(stimulus.covariance(g, noise))
                self.segments[(occ, prb)] = (h_re, h_im, n0_mant, n0_exp)
                self.covariances[(occ, prb)] = (r_re, r_im, int(r_exp))

                nre = 12 * len(symbols)
                index, _, y = stimulus.transmit(rng, h_re + 1j * h_im, self.orders, nre, noise)
                streams = (rng.standard_normal((nre, count)) + 1j * rng.standard_normal((nre, count))) / np.sqrt(2)
                y_re, y_im = stimulus.quantize(y + streams @ g.T)
                for position in range(nre):
                    key = (symbols[position // 12], 12 * prb + position % 12)
                    self.index[key] = index[position]
                    self.samples[key] = (y_re[position], y_im[position])

    def write_channels(self, memory, chan_base):
        """IRC channel records. The N0 field is written although IRC mode
        ignores it, so that a block reading it would show."""
        for (occ, prb), (h_re, h_im, n0_mant, n0_exp) in self.segments.items():
            record = bytearray(COV_OFFSET)
            record[0:4] = (n0_mant | n0_exp << 16).to_bytes(4, "little")
            for layer in range(self.nl):
                record[64 * (layer + 1):64 * (layer + 2)] = tc.complex_bytes(h_re[:, layer], h_im[:, layer])
            record += pack_cov_record(*self.covariances[(occ, prb)])
            memory.write(chan_base + thm_model.IRC_CHAN_STRIDE * (thm_model.NPRB * occ + prb), bytes(record))

    def write_plain_channels(self, memory, chan_base):
        """Channel records of the same segments for a job without IRC."""
        tc.Slot.write_channels(self, memory, chan_base)


def plant_edge(rng, h_re, h_im, value, column):
    """Puts value into a random stream and part of a column of H, and keeps
    every other component of that column within its magnitude."""
    bound = abs(value) - 1 if value < 0 else abs(value)
    h_re[:, column] = np.clip(h_re[:, column], -bound, bound)
    h_im[:, column] = np.clip(h_im[:, column], -bound, bound)
    part = h_re if rng.random() < 0.5 else h_im
    part[int(rng.integers(0, 16)), column] = value


def first_pass(case, ring, tag, slot, ranges, window=(0, 13), bases=None):
    return tc.first_pass(case, ring, tag, slot, ranges, window=window, bases=bases, irc=1)


def feedback(case, ring, tag, slot, ranges, bases, window=(0, 13), sigma=2.0, floor=256):
    tc.feedback(case, ring, tag, slot, ranges, bases, window=window, sigma=sigma, floor=floor, irc=1)


def own_outputs(case, bases, number):
    """PRIOR, LLR and STAT of a further job over the same MF store."""
    job = dict(bases)
    job["prior"] = bases["prior"] + 0x0010_0000 * number
    job["llr"] = bases["llr"] + 0x0008_0000 * number
    job["stat"] = bases["stat"] + 0x0001_0000 * number
    return job


def model_jobs(case):
    """The case's jobs run by the model on a copy of its memory, in
    submission order, for the generator's own checks."""
    memory = copy.deepcopy(case.memory)
    memory.read_faults = {address for kind, address in case.faults if kind == 1}
    counter = [0]
    return [thm_model.run_job(memory, ring, index, tc.RING_BASE[ring] + 128 * index, counter)
            for ring, index in case.jobs]


def stat_words(entry):
    """Words of a task's statistics record, from its expected writes."""
    task = entry["task"]
    for address, value, mask in entry["writes"]:
        if address == task["sta"] - task["sta"] % 64:
            offset = task["sta"] % 64
            return [(value >> (8 * offset + 32 * word)) & 0xFFFFFFFF for word in range(8)]
    raise SystemExit("task %d writes no statistics record" % task["seq"])


def stat_db(entry, nl):
    words = stat_words(entry)
    values = [(words[2 + layer // 2] >> (16 * (layer % 2))) & 0xFFFF for layer in range(nl)]
    return np.array([value - 65536 if value >= 32768 else value for value in values]) * DB_LSB


def bit_errors(slot, entry):
    """LLR signs of a task against the bits sent. A zero LLR counts as an
    error."""
    task = entry["task"]
    errors = 0
    for position in range(task["nre"]):
        key = (task["symbols"][position // 12], 12 * task["prb"] + position % 12)
        start = 0
        for layer, qm in enumerate(slot.orders):
            bits = stimulus.symbol_bits(slot.index[key][layer], qm)
            llr = entry["llr"][position, start:start + qm]
            errors += int(np.sum((llr <= 0) & (bits == 0)) + np.sum((llr >= 0) & (bits == 1)))
            start += qm
    return errors


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

def case_irc_single_layer(case):
    ranges = [(0, 3)]
    slot = IrcSlot(case.rng, [4], tc.prbs_of(ranges), tc.DMRS_2_11, interferers=2)
    first_pass(case, 0, 0x1C000001, slot, ranges)
    case.doorbell(0)
    case.wait_completions(1)


# R = N0 I on ring 0 beside the same segments without IRC on ring 1. The
# whitened and the plain SINR of every layer must agree within 0.1 dB.
def case_irc_white(case):
    ranges = [(40, 45)]
    slot = IrcSlot(case.rng, [2, 4, 6, 8], tc.prbs_of(ranges), tc.DMRS_2_11, kind="white")
    bases = first_pass(case, 0, 0x1C000011, slot, ranges)
    plain = dict(bases)
    plain["chan"] = bases["chan"] + 0x0008_0000
    plain["mf"] = bases["mf"] + 0x0020_0000
    plain["llr"] = bases["llr"] + 0x0010_0000
    plain["stat"] = bases["stat"] + 0x0001_0000
    slot.write_plain_channels(case.memory, plain["chan"])
    case.submit(1, case.descriptor(0x1C000012, 0, slot.orders, ranges, slot.mask, (0, 13), plain))
    case.doorbell(0)
    case.doorbell(1)
    case.wait_completions(2)

    whitened, reference = model_jobs(case)
    worst = 0.0
    for entry, other in zip(whitened["tasks"], reference["tasks"]):
        if entry["solve"]["flag"] or other["solve"]["flag"]:
            raise SystemExit("irc_white: task %d flagged" % entry["task"]["seq"])
        worst = max(worst, float(np.max(np.abs(stat_db(entry, slot.nl) - stat_db(other, slot.nl)))))
    if worst > 0.1:
        raise SystemExit("irc_white: SINR differs from the plain job by %.3f dB" % worst)


# One interferer 20 dB above the noise. The model must give fewer wrong LLR
# signs with IRC than without, where the plain job takes the interference
# as white noise of the same power per stream.
def case_irc_interferer(case):
    ranges = [(100, 107)]
    slot = IrcSlot(case.rng, [4, 4, 4, 4], tc.prbs_of(ranges), tc.DMRS_2_11, snr_db=25.0, interferers=1,
                   inr_db=20.0)
    bases = first_pass(case, 0, 0x1C000021, slot, ranges)
    case.doorbell(0)
    case.wait_completions(1)

    whitened = model_jobs(case)[0]
    memory = copy.deepcopy(case.memory)
    plain_slot = copy.copy(slot)
    plain_slot.segments = {}
    for key, (h_re, h_im, _, _) in slot.segments.items():
        r_re, r_im, r_exp = slot.covariances[key]
        power = float(np.mean(np.diagonal(r_re))) * 2.0 ** r_exp
        plain_slot.segments[key] = (h_re, h_im) + stimulus.encode_n0(power)
    plain_slot.write_plain_channels(memory, bases["chan"])
    desc = case.descriptor(0x1C000022, 0, slot.orders, ranges, slot.mask, (0, 13), bases)
    scratch = bases["stat"] + 0x0008_0000
    memory.write(scratch, thm_model.encode_descriptor(desc))
    reference = thm_model.run_job(memory, 0, 0, scratch, [0])
    with_irc = sum(bit_errors(slot, entry) for entry in whitened["tasks"])
    without = sum(bit_errors(slot, entry) for entry in reference["tasks"])
    if with_irc >= without:
        raise SystemExit("irc_interferer: %d wrong signs with IRC, %d without" % (with_irc, without))


# R of rank 4 with no noise. Every segment must be flagged by its
# covariance in the first pass and again in the feedback pass, with zero
# LLRs.
def case_irc_singular(case):
    ranges = [(200, 205)]
    slot = IrcSlot(case.rng, [6, 6, 6], tc.prbs_of(ranges), tc.DMRS_2_11, interferers=4, inr_db=20.0,
                   kind="singular")
    bases = first_pass(case, 0, 0x1C000031, slot, ranges)
    case.doorbell(0)
    case.wait_completions(1)
    feedback(case, 0, 0x1C000032, slot, ranges, bases)
    case.doorbell(0)
    case.wait_completions(2)

    for job in model_jobs(case):
        for entry in job["tasks"]:
            if not entry["solve"]["cov_flag"] or np.any(entry["llr"]) or not stat_words(entry)[0] >> 13 & 1:
                raise SystemExit("irc_singular: job %d task %d is not flagged by its covariance"
                                 % (job["index"], entry["task"]["seq"]))
        if (job["cpl"] >> (32 * 9)) & 0xFFFF != len(job["tasks"]):
            raise SystemExit("irc_singular: job %d counts the wrong number of covariance flags" % job["index"])


# IRC and plain jobs of both passes on both rings at once: 144-RE tasks
# (DMRS on symbols 2 and 3), one-layer tasks and eight-layer tasks.
def case_irc_mixed_rings(case):
    sources = []
    jobs = [(0, 1, [8], tc.DMRS_2_3, (10, 12)), (1, 0, [2, 4], tc.DMRS_2_3, (20, 22)),
            (0, 0, [4], tc.DMRS_2_11, (30, 33)), (1, 1, [8, 6, 4, 2, 8, 6, 4, 2], tc.DMRS_2_11, (40, 41)),
            (0, 1, [2, 2], tc.DMRS_2_11, (50, 53)), (1, 1, [6], tc.DMRS_2_3, (60, 61))]
    for number, (ring, irc, orders, mask, (first, last)) in enumerate(jobs):
        ranges = [(first, last)]
        if irc:
            slot = IrcSlot(case.rng, orders, tc.prbs_of(ranges), mask, interferers=int(case.rng.integers(1, 5)))
        else:
            slot = tc.Slot(case.rng, orders, tc.prbs_of(ranges), mask)
        bases = tc.first_pass(case, ring, 0x1C000040 + number, slot, ranges, irc=irc)
        sources.append((ring, irc, slot, ranges, bases))
    case.doorbell(0)
    case.doorbell(1)
    case.wait_completions(len(jobs))

    # feedback of each first pass on the other ring, with more first passes
    # between them
    for number, (ring, irc, slot, ranges, bases) in enumerate(sources):
        tc.feedback(case, 1 - ring, 0x1C000050 + number, slot, ranges, own_outputs(case, bases, 1), irc=irc)
        ranges = [(100 + 4 * number, 101 + 4 * number)]
        if number % 2:
            extra = IrcSlot(case.rng, [4, 2], tc.prbs_of(ranges), tc.DMRS_2_3)
        else:
            extra = tc.Slot(case.rng, [4, 2], tc.prbs_of(ranges), tc.DMRS_2_3)
        tc.first_pass(case, ring, 0x1C000060 + number, extra, ranges, irc=number % 2)
    case.doorbell(0)
    case.doorbell(1)
    case.wait_completions(len(case.jobs))


# A feedback pass over its own first pass's records, on part of its PRBs
# and a shorter window, so that the MF store is read by rank
def case_irc_feedback(case):
    ranges = [(10, 15)]
    slot = IrcSlot(case.rng, [4, 8, 2, 6], tc.prbs_of(ranges), tc.DMRS_2_11, snr_db=22.0)
    bases = first_pass(case, 0, 0x1C000071, slot, ranges)
    case.doorbell(0)
    case.wait_completions(1)
    feedback(case, 0, 0x1C000072, slot, [(10, 12), (14, 15)], bases)
    feedback(case, 1, 0x1C000073, slot, [(11, 13)], own_outputs(case, bases, 1), window=(3, 9), sigma=3.0)
    case.doorbell(0)
    case.doorbell(1)
    case.wait_completions(3)


# Ring 0 aborted 6,000 cycles into an IRC feedback job with a second one
# queued, while ring 1 runs the next slot's IRC first pass
def case_irc_abort_feedback(case):
    ranges = [(0, 39)]
    slot_a = IrcSlot(case.rng, [6, 6, 6, 6], tc.prbs_of(ranges), tc.DMRS_2_11)
    slot_b = IrcSlot(case.rng, [6, 6, 6, 6], tc.prbs_of(ranges), tc.DMRS_2_11)
    bases_a = first_pass(case, 0, 0x1C000081, slot_a, ranges)
    case.doorbell(0)
    case.wait_completions(1)
    feedback(case, 0, 0x1C000082, slot_a, ranges, bases_a)
    feedback(case, 0, 0x1C000083, slot_a, ranges, bases_a)
    first_pass(case, 1, 0x1C000084, slot_b, ranges)
    case.doorbell(0)
    case.doorbell(1)
    case.idle(6000)
    case.write(tc.REG_RING[0] + tc.REG_ABORT, 1)
    case.wait_completions(4)
    case.read(tc.REG_RING[0] + tc.REG_ABORT, 0)


# A failed COV beat in the third task of a first pass on ring 0, and on
# ring 1 a failed beat of a whitened Gram record in the second task of a
# feedback job over an earlier slot
def case_irc_cov_read_err(case):
    ranges = [(50, 57)]
    slot = IrcSlot(case.rng, [4, 4], tc.prbs_of(ranges), tc.DMRS_2_11)
    bases = first_pass(case, 0, 0x1C000091, slot, ranges)
    segment = thm_model.IRC_CHAN_STRIDE * 52
    case.faults.append((1, bases["chan"] + segment + COV_OFFSET + 64 * 3))

    earlier_ranges = [(120, 125)]
    earlier = IrcSlot(case.rng, [2, 6], tc.prbs_of(earlier_ranges), tc.DMRS_2_11)
    earlier_bases = tc.previous_slot(case, earlier_ranges, earlier, irc=1)
    feedback(case, 1, 0x1C000092, earlier, earlier_ranges, earlier_bases)
    record = earlier_bases["mf"] + thm_model.IRC_MF_STRIDE * 121 + thm_model.WHITE_OFFSET
    case.faults.append((1, record + 64 * 4))
    case.doorbell(0)
    case.doorbell(1)
    case.wait_completions(2)

    first, second = model_jobs(case)
    if [bool(entry["cov_failed"]) for entry in first["tasks"]] != [k == 2 for k in range(len(first["tasks"]))]:
        raise SystemExit("irc_cov_read_err: the COV fault does not meet the third task alone")
    if not first["tasks"][2]["solve"]["cov_flag"] or not stat_words(first["tasks"][2])[0] >> 12 & 1:
        raise SystemExit("irc_cov_read_err: the third task is not flagged by its covariance with READ_ERR")
    met = second["tasks"][1]
    if not met["record_failed"] or not met["solve"]["flag"] or met["solve"]["cov_flag"]:
        raise SystemExit("irc_cov_read_err: the zeroed record must flag its segment by the pivots")


# An IRC feedback job with CHAN base and size zero, which must pass its
# checks and run, and the same descriptor without IRC, which must fail
def case_irc_no_chan(case):
    ranges = [(140, 145)]
    slot = IrcSlot(case.rng, [8, 8], tc.prbs_of(ranges), tc.DMRS_2_11)
    bases = tc.previous_slot(case, ranges, slot, irc=1)
    desc = case.descriptor(0x1C0000A1, 1, slot.orders, ranges, slot.mask, (0, 13), bases, irc=1)
    desc["chan"] = (0, 0)
    plan = thm_model.plan_job(desc)
    case.memory.write(bases["prior"], slot.priors(case.rng, plan, 2.0))
    case.submit(0, desc)
    plain = dict(desc)
    plain.update({"tag": 0x1C0000A2, "irc": 0})
    case.submit(0, plain)
    case.doorbell(0)
    case.wait_completions(2)

    runs, fails = model_jobs(case)
    if runs["status"] != thm_model.ST_DONE or fails["failures"] != ["size_chan"]:
        raise SystemExit("irc_no_chan: expected a job that runs and one that fails on CHAN's size alone")


# IRC descriptors one byte short of the IRC strides, each of which must
# fail, then the same jobs at full size, which run
def case_irc_desc_errors(case):
    ranges = [(270, 272)]
    slot = IrcSlot(case.rng, [2, 4], tc.prbs_of(ranges), tc.DMRS_2_11)
    bases = tc.job_bases(case)
    slot.write(case.memory, bases["y"], bases["chan"])
    first = case.descriptor(0x1C0000B0, 0, slot.orders, ranges, slot.mask, (0, 13), bases, irc=1)
    case.memory.write(bases["prior"], slot.priors(case.rng, thm_model.plan_job(first), 2.0))
    tag = [0x1C0000B0]
    expected = []

    def submit(pass_, change=None, failure=None):
        tag[0] += 1
        desc = case.descriptor(tag[0], pass_, slot.orders, ranges, slot.mask, (0, 13), bases, irc=1)
        if change:
            name, delta = change
            base, size = desc[name]
            desc[name] = (base, size + delta)
        case.submit(0, desc)
        expected.append([failure] if failure else [])

    submit(0, ("chan", -1), "size_chan")
    submit(0, ("mf", -1), "size_mf")
    submit(1, ("mf", -1), "size_mf")
    submit(0)
    case.doorbell(0)
    case.wait_completions(4)
    submit(1)
    case.doorbell(0)
    case.wait_completions(5)

    for job, failures in zip(model_jobs(case), expected):
        if job["failures"] != failures:
            raise SystemExit("irc_desc_errors: job %d fails %s, expected %s" % (job["index"], job["failures"],
                                                                                   failures))
    plain = dict(first)
    plain["irc"] = 0
    _, plan = thm_model.check_descriptor(plain)
    _, irc_plan = thm_model.check_descriptor(first)
    if not (irc_plan["need"]["chan"] > plan["need"]["chan"] and irc_plan["need"]["mf"] > plan["need"]["mf"]):
        raise SystemExit("irc_desc_errors: the IRC sizes do not exceed the plain ones")


# IRC first passes on both rings beside an IRC feedback job over an earlier
# slot, all rung at once, so that IRC tasks fill every step. The variant
# irc_reset_in_traffic resets the block in the middle of it.
def case_irc_reset_traffic(case):
    ranges = [(0, 19)]
    earlier = IrcSlot(case.rng, [8] * 8, tc.prbs_of(ranges), tc.DMRS_2_11, snr_db=30.0, spread_db=6.0)
    earlier_bases = tc.previous_slot(case, ranges, earlier, irc=1)
    feedback(case, 1, 0x1C0000C1, earlier, ranges, earlier_bases, sigma=3.0)
    current = IrcSlot(case.rng, [8] * 8, tc.prbs_of(ranges), tc.DMRS_2_11, snr_db=30.0, spread_db=6.0)
    first_pass(case, 0, 0x1C0000C2, current, ranges)
    other = [(40, 49)]
    slot = IrcSlot(case.rng, [4, 4, 6], tc.prbs_of(other), tc.DMRS_2_3)
    first_pass(case, 1, 0x1C0000C3, slot, other)
    case.doorbell(0)
    case.doorbell(1)
    case.wait_completions(3)


# Rounds of four jobs on one ring, rung at once, whose tasks retire mode
# after mode: IRC first pass, plain feedback, IRC feedback, plain first
# pass. The feedback jobs read the records of earlier slots, so that no job
# waits on another.
MODE_ROUNDS = ((0, [4, 2], tc.DMRS_2_11, 3), (1, [8, 6, 4, 2, 8, 6, 4, 2], tc.DMRS_2_3, 2),
               (0, [6], tc.DMRS_2_11, 2))


def case_irc_mode_changes(case):
    tag = 0x1C0000F0
    for number, (ring, orders, mask, prbs) in enumerate(MODE_ROUNDS):
        ranges = [(20 * number, 20 * number + prbs - 1)]
        current = IrcSlot(case.rng, orders, tc.prbs_of(ranges), mask, interferers=int(case.rng.integers(1, 5)))
        first_pass(case, ring, tag + 4 * number, current, ranges)
        earlier = tc.Slot(case.rng, orders, tc.prbs_of(ranges), mask)
        tc.feedback(case, ring, tag + 4 * number + 1, earlier, ranges, tc.previous_slot(case, ranges, earlier))
        earlier_irc = IrcSlot(case.rng, orders, tc.prbs_of(ranges), mask)
        feedback(case, ring, tag + 4 * number + 2, earlier_irc, ranges,
                 tc.previous_slot(case, ranges, earlier_irc, irc=1))
        plain = tc.Slot(case.rng, orders, tc.prbs_of(ranges), mask)
        tc.first_pass(case, ring, tag + 4 * number + 3, plain, ranges)
        case.doorbell(ring)
        case.wait_completions(4 * (number + 1))

    modes = []
    for job in model_jobs(case):
        if job["status"] != thm_model.ST_DONE or not job["tasks"]:
            raise SystemExit("irc_mode_changes: job %d does not run" % job["index"])
        modes += [tc.job_mode(job["desc"])] * len(job["tasks"])
    changes = list(zip(modes, modes[1:]))
    for change in ((tc.MODE_IRC_FIRST, tc.MODE_FEEDBACK), (tc.MODE_IRC_FEEDBACK, tc.MODE_FIRST)):
        if changes.count(change) != len(MODE_ROUNDS):
            raise SystemExit("irc_mode_changes: change %d to %d made %d times" % (*change, changes.count(change)))


# H at rms 2^13 with a component at -2^15, -2^14, 2^15 - 1 or -2^15 + 1 in
# one column of every segment, through an IRC first pass and an IRC
# feedback job over its records. Every segment must take a negative column
# exponent and an output exponent, with no flag and no Whiten saturation.
STRONG_EDGES = (-32768, -16384, 32767, -32767)


def case_irc_strong(case):
    ranges = [(60, 67)]
    slot = IrcSlot(case.rng, [4, 6, 2, 8], tc.prbs_of(ranges), tc.DMRS_2_11, spread_db=6.0, h_scale=4.0,
                   edges=STRONG_EDGES)
    bases = first_pass(case, 0, 0x1C000101, slot, ranges)
    case.doorbell(0)
    case.wait_completions(1)
    feedback(case, 0, 0x1C000102, slot, ranges, bases)
    case.doorbell(0)
    case.wait_completions(2)

    for key, (h_re, h_im, _, _) in slot.segments.items():
        white = irc.first_pass(h_re, h_im, *slot.covariances[key])["white"]
        if white["flag"] or white["xsat"] or white["ex"] < 2 or np.min(white["hs"]) > -3:
            raise SystemExit("irc_strong: segment %s has flag %d, %d saturations, ex %d, hs %s" % (
                key, white["flag"], white["xsat"], white["ex"], list(white["hs"])))
    for job in model_jobs(case):
        if job["status"] != thm_model.ST_DONE or any(entry["solve"]["flag"] for entry in job["tasks"]):
            raise SystemExit("irc_strong: job %d does not run clean" % job["index"])


# IRC first pass over the whole slot: 546 tasks of 8 layers of 256-QAM
def case_irc_full_slot(case):
    ranges = [(0, 272)]
    slot = IrcSlot(case.rng, [8] * 8, tc.prbs_of(ranges), tc.DMRS_2_11, snr_db=30.0, spread_db=6.0)
    first_pass(case, 0, 0x1C0000D1, slot, ranges)
    case.doorbell(0)
    case.wait_completions(1)


# The IRC first pass over the whole slot on ring 0 and, rung in the same
# cycle, an IRC feedback job of the previous slot over PRBs 0 to
# feedback_prbs - 1
def irc_slot(case, feedback_prbs):
    ranges = [(0, 272)]
    previous = IrcSlot(case.rng, [8] * 8, tc.prbs_of(ranges), tc.DMRS_2_11, snr_db=30.0, spread_db=6.0)
    previous_bases = tc.previous_slot(case, ranges, previous, irc=1)
    current = IrcSlot(case.rng, [8] * 8, tc.prbs_of(ranges), tc.DMRS_2_11, snr_db=30.0, spread_db=6.0)
    first_pass(case, 0, 0x1C0000E1, current, ranges)
    feedback(case, 1, 0x1C0000E2, previous, [(0, feedback_prbs - 1)], previous_bases, sigma=3.0)
    case.doorbell(0)
    case.doorbell(1)
    case.wait_completions(2)


def case_irc_reference_slot(case):
    irc_slot(case, 137)


CASES = {
    "irc_single_layer": case_irc_single_layer,
    "irc_white": case_irc_white,
    "irc_interferer": case_irc_interferer,
    "irc_singular": case_irc_singular,
    "irc_mixed_rings": case_irc_mixed_rings,
    "irc_feedback": case_irc_feedback,
    "irc_abort_feedback": case_irc_abort_feedback,
    "irc_cov_read_err": case_irc_cov_read_err,
    "irc_no_chan": case_irc_no_chan,
    "irc_desc_errors": case_irc_desc_errors,
    "irc_reset_traffic": case_irc_reset_traffic,
    "irc_mode_changes": case_irc_mode_changes,
    "irc_strong": case_irc_strong,
    "irc_full_slot": case_irc_full_slot,
    "irc_reference_slot": case_irc_reference_slot,
}


def register(cases, name):
    """Adds the cases of this file. irc_slot_share_N is the IRC slot with
    its feedback job over N PRBs, for N from 1 to 273."""
    cases.update(CASES)
    prefix, _, number = name.rpartition("_")
    if prefix == "irc_slot_share" and number.isdigit() and 1 <= int(number) <= thm_model.NPRB:
        cases[name] = lambda case: irc_slot(case, int(number))
