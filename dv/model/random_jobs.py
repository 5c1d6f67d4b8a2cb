# =============================================================================
# random_jobs.py : random top-level job mixes and the identical-columns cases
# =============================================================================

import copy

import numpy as np

import irc_cases
import stimulus
import thm_model
import top_cases as tc

ORDERS = (2, 4, 6, 8)
FLOORS = (1, 16, 64, 256, 1024, 4096)
MAX_TASKS = 60
CYCLES_PER_TASK = 200
PHASES = 4


# -----------------------------------------------------------------------------
# Slot with drawn channel conditions
# -----------------------------------------------------------------------------

class DrawnSlot(tc.Slot):
    """A slot whose segments each draw their SNR, and now and then two
    identical columns at 40 dB or a fade that leaves N0 to set the block
    exponent."""

    def __init__(self, rng, orders, prbs, mask, snr_db=(0.0, 40.0), spread_db=10.0,
                 identical_share=0.0, fade_share=0.0, identical_snr_db=40.0):
        self.orders = list(orders)
        self.nl = len(orders)
        self.mask = mask
        self.segments = {}
        self.index = {}
        self.samples = {}
        runs, occasion, _ = thm_model.serving(mask)
        for occ in range(len(runs)):
            symbols = [s for s in range(14) if not mask >> s & 1 and occasion[s] == occ]
            for prb in prbs:
                snr = float(rng.uniform(*snr_db))
                h = stimulus.rayleigh(rng, (), self.nl, spread_db)
                draw = rng.random()
                if self.nl >= 2 and draw < identical_share:
                    first = int(rng.integers(0, self.nl - 1))
                    h[:, first + 1] = h[:, first]
                    snr = identical_snr_db
                elif draw < identical_share + fade_share:
                    h = h * 10.0 ** (-rng.uniform(30, 80) / 20)
                h_re, h_im = stimulus.quantize(h)
                n0_mant, n0_exp = stimulus.encode_n0(stimulus.noise_variance(snr), rng)
                self.segments[(occ, prb)] = (h_re, h_im, n0_mant, n0_exp)
                nre = 12 * len(symbols)
                index, _, y = stimulus.transmit(rng, h_re + 1j * h_im, self.orders, nre,
                                                n0_mant * 2.0 ** n0_exp)
                y_re, y_im = stimulus.quantize(y)
                for position in range(nre):
                    key = (symbols[position // 12], 12 * prb + position % 12)
                    self.index[key] = index[position]
                    self.samples[key] = (y_re[position], y_im[position])


# -----------------------------------------------------------------------------
# Drawn descriptor fields
# -----------------------------------------------------------------------------

def draw_mask(rng):
    while True:
        mask = 0
        for _ in range(int(rng.integers(1, 5))):
            start = int(rng.integers(0, 14))
            mask |= 1 << start
            if start < 13 and rng.random() < 0.3:
                mask |= 1 << (start + 1)
        if len(thm_model.dmrs_runs(mask)) <= 4:
            return mask


def data_symbols(mask, window):
    return [s for s in range(window[0], window[1] + 1) if not mask >> s & 1]


def draw_window(rng, mask, inside=(0, 13)):
    """A window inside the given one that holds 1 to 12 data symbols, or
    None when the mask leaves none."""
    if not data_symbols(mask, inside):
        return None
    for _ in range(100):
        if rng.random() < 0.4:
            window = inside
        else:
            first = int(rng.integers(inside[0], inside[1] + 1))
            window = (first, int(rng.integers(first, inside[1] + 1)))
        if 1 <= len(data_symbols(mask, window)) <= 12:
            return window
    return None


def draw_ranges(rng):
    count = int(rng.integers(1, 9))
    starts = sorted(int(s) for s in rng.choice(thm_model.NPRB, size=count, replace=False))
    if rng.random() < 0.2:
        starts[0] = 0
    ranges = []
    for number, start in enumerate(starts):
        limit = starts[number + 1] - 1 if number + 1 < count else thm_model.NPRB - 1
        last = min(start + int(rng.integers(0, 3)), limit)
        if number + 1 == count and rng.random() < 0.2:
            last = limit
        ranges.append((start, last))
    return ranges


def ranges_of(prbs):
    ranges = []
    for prb in sorted(prbs):
        if ranges and prb == ranges[-1][1] + 1:
            ranges[-1] = (ranges[-1][0], prb)
        else:
            ranges.append((prb, prb))
    return ranges


def draw_subset(rng, ranges):
    """Non-contiguous PRBs of a first pass, as at most eight ranges."""
    prbs = tc.prbs_of(ranges)
    keep = [prb for prb in prbs if rng.random() < 0.6] or [prbs[int(rng.integers(0, len(prbs)))]]
    return ranges_of(keep)[:8]


def task_count(mask, window, ranges):
    _, occasion, _ = thm_model.serving(mask)
    served = {occasion[s] for s in data_symbols(mask, window)}
    return len(served) * len(tc.prbs_of(ranges))


def draw_allocation(rng):
    while True:
        mask = draw_mask(rng)
        window = draw_window(rng, mask)
        if window is None:
            continue
        ranges = draw_ranges(rng)
        if 1 <= task_count(mask, window, ranges) <= MAX_TASKS:
            return mask, window, ranges


def draw_orders(rng):
    nl = int(rng.integers(1, 9))
    return [ORDERS[int(rng.integers(0, 4))] for _ in range(nl)]


def draw_slot(rng, orders, ranges, mask, irc=0):
    if irc:
        return draw_irc_slot(rng, orders, ranges, mask)
    return DrawnSlot(rng, orders, tc.prbs_of(ranges), mask, snr_db=(0.0, 40.0),
                     spread_db=float(rng.uniform(0, 20)), identical_share=0.06, fade_share=0.06)


def draw_irc_slot(rng, orders, ranges, mask):
    """Up to four interferers of up to 20 dB, and now and then R = N0 I or
    a singular R."""
    draw = rng.random()
    kind = "singular" if draw < 0.05 else "white" if draw < 0.15 else "normal"
    return irc_cases.IrcSlot(rng, orders, tc.prbs_of(ranges), mask, snr_db=float(rng.uniform(0, 40)),
                             spread_db=float(rng.uniform(0, 20)), interferers=int(rng.integers(1, 5)),
                             inr_db=float(rng.uniform(0, 20)), kind=kind)


def draw_irc(rng, irc_share):
    """Whether a first pass runs in IRC mode. Without IRC no number is
    drawn, so that the mixes of earlier releases stay as they were."""
    return int(irc_share > 0 and rng.random() < irc_share)


# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------

class Source:
    """A first pass whose matched-filter store feedback jobs may read."""

    def __init__(self, slot, ranges, window, bases, ring, irc=0):
        self.slot = slot
        self.ranges = ranges
        self.window = window
        self.bases = bases
        self.ring = ring
        self.irc = irc


def new_first_pass(case, rng, ring, tag, irc_share=0.0):
    irc = draw_irc(rng, irc_share)
    mask, window, ranges = draw_allocation(rng)
    slot = draw_slot(rng, draw_orders(rng), ranges, mask, irc)
    bases = tc.first_pass(case, ring, tag, slot, ranges, window=window, irc=irc)
    case.pending[ring] += task_count(mask, window, ranges)
    return Source(slot, ranges, window, bases, ring, irc)


def earlier_slot(case, rng, tag, irc=0):
    """A first pass run by the model alone, so that its matched-filter store
    is in the memory image before the case starts."""
    mask, window, ranges = draw_allocation(rng)
    slot = draw_slot(rng, draw_orders(rng), ranges, mask, irc)
    bases = tc.job_bases(case)
    slot.write(case.memory, bases["y"], bases["chan"])
    desc = case.descriptor(tag, 0, slot.orders, ranges, mask, window, bases, irc=irc)
    scratch = bases["stat"] + 0x0008_0000
    case.memory.write(scratch, thm_model.encode_descriptor(desc))
    thm_model.run_job(case.memory, 0, 0, scratch, [0])
    return Source(slot, ranges, window, bases, None, irc)


def new_feedback(case, rng, ring, tag, source):
    """Feedback over drawn PRBs and symbols of the source. Its prior, LLR
    and statistics buffers lie in a region of their own."""
    bases = tc.job_bases(case)
    bases["chan"] = source.bases["chan"]
    bases["mf"] = source.bases["mf"]
    while True:
        ranges = draw_subset(rng, source.ranges)
        window = draw_window(rng, source.slot.mask, source.window)
        if window is not None and task_count(source.slot.mask, window, ranges) >= 1:
            break
    case.pending[ring] += task_count(source.slot.mask, window, ranges)
    tc.feedback(case, ring, tag, source.slot, ranges, bases, window=window,
                sigma=float(rng.uniform(0.5, 4.0)), floor=FLOORS[int(rng.integers(0, len(FLOORS)))],
                saturated=rng.random() < 0.1, irc=source.irc)


# Precoder jobs: lambda of each PRB from an SNR of 0 to 40 dB, and now and
# then lambda = 0 or a zero channel column
PREC_ZERO_LAMBDA = 0.08
PREC_ZERO_COLUMN = 0.06


def draw_precoder_ranges(rng, limit):
    while True:
        ranges = draw_ranges(rng)
        if len(tc.prbs_of(ranges)) <= limit:
            return ranges


def draw_channels(rng, nl, prbs):
    import prec_cases
    channels = prec_cases.Channels(rng, nl, prbs, spread_db=float(rng.uniform(0, 20)))
    for prb in prbs:
        draw = rng.random()
        value = nl * float(stimulus.noise_variance(rng.uniform(0.0, 40.0)))
        if draw < PREC_ZERO_LAMBDA:
            value = 0.0
        elif draw < PREC_ZERO_LAMBDA + PREC_ZERO_COLUMN:
            channels.zero_column(prb, int(rng.integers(0, nl)))
        channels.records[prb][2:] = stimulus.encode_n0(value, rng)
    return channels


def precoder_descriptor(case, rng, tag, limit):
    """A precoder job of 1 to 8 layers under either normalization, with
    CHAN, LLR and STAT buffers of its own."""
    import prec_cases
    nl = int(rng.integers(1, 9))
    ranges = draw_precoder_ranges(rng, limit)
    bases = tc.job_bases(case)
    draw_channels(rng, nl, tc.prbs_of(ranges)).write(case.memory, bases["chan"])
    return prec_cases.descriptor(tag, nl, ranges, bases, norm=int(rng.integers(0, 2)))


def new_precoder(case, rng, ring, tag):
    desc = precoder_descriptor(case, rng, tag, MAX_TASKS)
    case.pending[ring] += len(tc.prbs_of(desc["ranges"]))
    case.submit(ring, desc)


# -----------------------------------------------------------------------------
# Doorbells
# -----------------------------------------------------------------------------

def ring_doorbells(case, rng, targets, gap):
    """Rings each ring's doorbell in steps of one to three descriptors up
    to its target, the two rings interleaved, with a drawn idle time ahead
    of each write."""
    tails = {ring: case.rung[ring] for ring in targets}
    while any(tails[ring] < targets[ring] for ring in targets):
        ring = int(rng.choice([r for r in targets if tails[r] < targets[r]]))
        tails[ring] = min(targets[ring], tails[ring] + int(rng.integers(1, 4)))
        idle = int(rng.integers(0, gap)) if rng.random() < 0.7 else 0
        if idle:
            case.idle(idle)
        case.write(tc.REG_RING[ring] + tc.REG_TAIL, tails[ring])
        case.rung_order += [(ring, index) for index in range(case.rung[ring], tails[ring])]
        case.rung[ring] = tails[ring]


# -----------------------------------------------------------------------------
# Random mix
# -----------------------------------------------------------------------------

class Mix:
    """Jobs of one random mix. Rings hold RING_SIZE - 1 descriptors and the
    completion ring CPL_SIZE - 1 entries, so neither wraps."""

    def __init__(self, case, rng, number, irc_share=0.0, prec_share=0.0):
        self.case = case
        self.rng = rng
        self.tag = 0x7A000000 | number << 16
        self.sources = []
        self.irc_share = irc_share
        self.prec_share = prec_share

    def next_tag(self):
        self.tag += 1
        return self.tag

    def ring_with_room(self, ring):
        case = self.case
        if len(case.jobs) >= tc.CPL_SIZE - 1:
            return None
        for choice in (ring, 1 - ring):
            if case.next_index[choice] < tc.RING_SIZE - 1:
                return choice
        return None

    def add_job(self, ring, feedback_share=0.35):
        """A first pass or a feedback job. Returns the first pass, or None."""
        rng = self.rng
        ring = self.ring_with_room(ring)
        if ring is None:
            return None
        # Without precoder jobs no number is drawn, so the earlier mixes
        # keep their jobs
        if self.prec_share > 0 and rng.random() < self.prec_share:
            new_precoder(self.case, rng, ring, self.next_tag())
            return None
        if rng.random() < feedback_share:
            if self.sources and rng.random() < 0.6:
                source = self.sources[int(rng.integers(0, len(self.sources)))]
            else:
                source = earlier_slot(self.case, rng, self.next_tag(), draw_irc(rng, self.irc_share))
            new_feedback(self.case, rng, ring, self.next_tag(), source)
            return None
        return new_first_pass(self.case, rng, ring, self.next_tag(), self.irc_share)

    def phase(self):
        """Jobs on both rings, rung at drawn times. None, one or both rings
        are aborted, with descriptors rung behind each abort. First passes
        that an abort may cut short are no source for later feedback."""
        case = self.case
        rng = self.rng
        case.pending = [0, 0]
        made = []
        for _ in range(int(rng.integers(4, 9))):
            made.append(self.add_job(int(rng.integers(0, 2))))
        draw = rng.random()
        aborted = [] if draw < 0.35 else [int(rng.integers(0, 2))] if draw < 0.85 else [0, 1]
        aborted = [ring for ring in aborted if case.next_index[ring] > case.rung[ring]]
        rng.shuffle(aborted)
        if not aborted:
            ring_doorbells(case, rng, {0: case.next_index[0], 1: case.next_index[1]}, 4000)
        else:
            # The other ring is sometimes still being rung when the abort comes
            targets = {ring: case.next_index[ring] for ring in (0, 1)}
            for ring in (0, 1):
                if ring not in aborted and rng.random() < 0.3:
                    targets[ring] = min(targets[ring], case.rung[ring] + 1)
            ring_doorbells(case, rng, targets, 3000)
            for ring in aborted:
                case.idle(int(rng.integers(100, max(200, CYCLES_PER_TASK * case.pending[ring]))))
                case.write(tc.REG_RING[ring] + tc.REG_ABORT, 1)
                if rng.random() < 0.2:
                    case.idle(int(rng.integers(0, 50)))
                    case.write(tc.REG_RING[ring] + tc.REG_ABORT, 1)
            cut = [source for source in made if source is not None and source.ring in aborted]
            made = [source for source in made if source not in cut]
            for ring in aborted:
                for _ in range(int(rng.integers(0, 3))):
                    made.append(self.add_job(ring, feedback_share=0.5))
            case.idle(int(rng.integers(0, 400)))
            ring_doorbells(case, rng, {0: case.next_index[0], 1: case.next_index[1]}, 2000)
        case.wait_completions(len(case.jobs))
        for ring in aborted:
            case.read(tc.REG_RING[ring] + tc.REG_ABORT, 0)
        self.sources += [source for source in made if source is not None]


def random_mix(case, number, irc_share=0.0, prec_share=0.0):
    """Phases of jobs on both rings. Each phase runs feedback on the output
    of earlier phases and may abort one or both rings. irc_share is the
    share of first passes in IRC mode, whose feedback jobs follow them, and
    prec_share the share of precoder jobs."""
    rng = np.random.default_rng(number)
    case.rng = rng
    case.rung = [0, 0]
    case.pending = [0, 0]
    case.rung_order = []
    mix = Mix(case, rng, number, irc_share, prec_share)
    for _ in range(PHASES):
        mix.phase()

    # The expected file lists jobs in doorbell order, as the model check
    # replays them
    assert sorted(case.rung_order) == sorted(case.jobs)
    case.jobs = case.rung_order


# -----------------------------------------------------------------------------
# Two identical channel columns at high SNR
# -----------------------------------------------------------------------------

def case_identical_columns(case):
    """Four layers whose channel has two equal columns in every segment, at
    40 dB, on two separate PRB ranges. The model must flag segments and
    give them zero LLRs, or the case would not test the pivot threshold."""
    ranges = [(60, 63), (100, 101)]
    slot = DrawnSlot(case.rng, [2, 4, 6, 8], tc.prbs_of(ranges), tc.DMRS_2_11, snr_db=(40.0, 40.0),
                     spread_db=0.0, identical_share=1.0)
    tc.first_pass(case, 0, 0x1DC00001, slot, ranges)
    case.doorbell(0)
    case.wait_completions(1)

    memory = copy.deepcopy(case.memory)
    job = thm_model.run_job(memory, 0, 0, tc.RING_BASE[0], [0])
    flagged = [entry for entry in job["tasks"] if entry["solve"]["flag"]]
    if not flagged or any(np.any(entry["llr"]) for entry in flagged):
        raise SystemExit("identical_columns: the model flags %d of %d segments, or gives a flagged one LLRs"
                         % (len(flagged), len(job["tasks"])))


def case_identical_columns_n0(case):
    """Two equal columns and N0 = 0 in every segment, so that every pivot
    of the pair is a rounding residue near zero and some are zero or
    negative. Every segment must be flagged with zero LLRs."""
    ranges = [(20, 35)]
    slot = DrawnSlot(case.rng, [2, 4, 6, 8], tc.prbs_of(ranges), tc.DMRS_2_11, spread_db=0.0,
                     identical_share=1.0, identical_snr_db=np.inf)
    tc.first_pass(case, 0, 0x1DC00002, slot, ranges)
    case.doorbell(0)
    case.wait_completions(1)

    memory = copy.deepcopy(case.memory)
    job = thm_model.run_job(memory, 0, 0, tc.RING_BASE[0], [0])
    tasks = job["tasks"]
    low = [entry for entry in tasks if min(entry["ldl"]["d"]) <= 0]
    if not low or any(not entry["solve"]["flag"] or np.any(entry["llr"]) for entry in tasks):
        raise SystemExit("identical_columns_n0: %d of %d segments with a pivot at or below zero, "
                         "and every segment must be flagged with zero LLRs" % (len(low), len(tasks)))


# -----------------------------------------------------------------------------
# Registration
# -----------------------------------------------------------------------------

IRC_SHARE = 0.4
PREC_SHARE = 0.35


def register(cases, name):
    """Adds the cases of this file. rnd_mix_N and rnd_irc_mix_N are any
    positive N, the second with IRC jobs."""
    cases["identical_columns"] = case_identical_columns
    cases["identical_columns_n0"] = case_identical_columns_n0
    prefix, _, number = name.rpartition("_")
    if prefix == "rnd_mix" and number.isdigit() and int(number) > 0:
        cases[name] = lambda case: random_mix(case, int(number))
    if prefix == "rnd_irc_mix" and number.isdigit() and int(number) > 0:
        cases[name] = lambda case: random_mix(case, int(number), IRC_SHARE)
    if prefix == "rnd_prec_mix" and number.isdigit() and int(number) > 0:
        cases[name] = lambda case: precoder_mix(case, int(number))


def precoder_mix(case, number):
    """A random mix with precoder jobs beside IRC and plain jobs. The
    generator stops unless the model flags a precoder PRB by its pivots, by
    a zero norm, and runs each normalization."""
    random_mix(case, number, IRC_SHARE, PREC_SHARE)
    memory = copy.deepcopy(case.memory)
    counter = [0]
    causes = set()
    for ring, index in case.jobs:
        job = thm_model.run_job(memory, ring, index, tc.RING_BASE[ring] + 128 * index, counter)
        if not job.get("desc", {}).get("prec") or job["status"] == thm_model.ST_DESC_ERR:
            continue
        causes.add("norm %d" % job["desc"]["norm"])
        for entry in job["tasks"]:
            if entry["solve"]["flag"]:
                causes.add("zero norm" if entry["solve"]["znorm"] else "pivot")
    missing = {"norm 0", "norm 1", "pivot", "zero norm"} - causes
    if missing:
        raise SystemExit("rnd_prec_mix_%d: no precoder job shows %s" % (number, ", ".join(sorted(missing))))
