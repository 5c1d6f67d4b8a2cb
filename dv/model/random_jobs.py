# =============================================================================
# random_jobs.py : random top-level job mixes and the identical-columns case
# =============================================================================

import copy

import numpy as np

import stimulus
import thm_model
import top_cases as tc

ORDERS = (2, 4, 6, 8)
FLOORS = (1, 16, 64, 256, 1024, 4096)
MAX_TASKS = 60
CYCLES_PER_TASK = 200
FEEDBACK_SLOTS = 2


# -----------------------------------------------------------------------------
# Slot with drawn channel conditions
# -----------------------------------------------------------------------------

class DrawnSlot(tc.Slot):
    """A slot whose segments each draw their SNR, and now and then two
    identical columns at 40 dB or a fade that leaves N0 to set the block
    exponent."""

    def __init__(self, rng, orders, prbs, mask, snr_db=(0.0, 40.0), spread_db=10.0,
                 identical_share=0.0, fade_share=0.0):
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
                    snr = 40.0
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


def draw_slot(rng, orders, ranges, mask):
    return DrawnSlot(rng, orders, tc.prbs_of(ranges), mask, snr_db=(0.0, 40.0),
                     spread_db=float(rng.uniform(0, 20)), identical_share=0.06, fade_share=0.06)


# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------

class Source:
    """A first pass whose matched-filter store feedback jobs may read."""

    def __init__(self, slot, ranges, window, bases):
        self.slot = slot
        self.ranges = ranges
        self.window = window
        self.bases = bases
        self.feedbacks = 0


def new_first_pass(case, rng, ring, tag):
    mask, window, ranges = draw_allocation(rng)
    slot = draw_slot(rng, draw_orders(rng), ranges, mask)
    bases = tc.first_pass(case, ring, tag, slot, ranges, window=window)
    case.pending[ring] += task_count(mask, window, ranges)
    return Source(slot, ranges, window, bases)


def earlier_slot(case, rng, tag):
    """A first pass run by the model alone, so that its matched-filter store
    is in the memory image before the case starts."""
    mask, window, ranges = draw_allocation(rng)
    slot = draw_slot(rng, draw_orders(rng), ranges, mask)
    bases = tc.job_bases(case)
    slot.write(case.memory, bases["y"], bases["chan"])
    desc = case.descriptor(tag, 0, slot.orders, ranges, mask, window, bases)
    scratch = bases["stat"] + 0x0008_0000
    case.memory.write(scratch, thm_model.encode_descriptor(desc))
    thm_model.run_job(case.memory, 0, 0, scratch, [0])
    return Source(slot, ranges, window, bases)


def new_feedback(case, rng, ring, tag, source):
    """Feedback over drawn PRBs and symbols of the source, with its own
    prior, LLR and statistics buffers."""
    source.feedbacks += 1
    number = source.feedbacks
    bases = dict(source.bases)
    bases["prior"] = source.bases["prior"] + 0x0008_0000 * number
    bases["llr"] = source.bases["llr"] + 0x0008_0000 * number
    bases["stat"] = source.bases["stat"] + 0x0001_0000 * number
    while True:
        ranges = draw_subset(rng, source.ranges)
        window = draw_window(rng, source.slot.mask, source.window)
        if window is not None and task_count(source.slot.mask, window, ranges) >= 1:
            break
    saturated = rng.random() < 0.1
    case.pending[ring] += task_count(source.slot.mask, window, ranges)
    tc.feedback(case, ring, tag, source.slot, ranges, bases, window=window,
                sigma=float(rng.uniform(0.5, 4.0)), floor=FLOORS[int(rng.integers(0, len(FLOORS)))],
                saturated=saturated)


# -----------------------------------------------------------------------------
# Doorbells and abort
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
        case.rung[ring] = tails[ring]


def random_mix(case, number):
    """Two phases of jobs on both rings. The second phase runs feedback on
    the first phase's output and may abort one ring while the other runs,
    with descriptors rung behind the abort."""
    rng = np.random.default_rng(number)
    case.rng = rng
    case.rung = [0, 0]
    case.pending = [0, 0]
    tag = [0x7A000000 | number << 16]

    def next_tag():
        tag[0] += 1
        return tag[0]

    def submit_first_passes(count, rings):
        made = []
        for _ in range(count):
            ring = int(rng.choice(rings))
            if rng.random() < 0.35:
                new_feedback(case, rng, ring, next_tag(), earlier_slot(case, rng, next_tag()))
            else:
                made.append(new_first_pass(case, rng, ring, next_tag()))
        return made

    # Phase 1: first passes and feedback of earlier slots
    sources = submit_first_passes(int(rng.integers(5, 10)), [0, 1])
    ring_doorbells(case, rng, {0: case.next_index[0], 1: case.next_index[1]}, 4000)
    case.wait_completions(len(case.jobs))

    # Phase 2: feedback of phase 1 and the next slot, and the abort
    case.pending = [0, 0]
    abort_ring = int(rng.integers(0, 2)) if rng.random() < 0.85 else None
    for source in sources:
        for _ in range(int(rng.integers(0, FEEDBACK_SLOTS + 1))):
            new_feedback(case, rng, int(rng.integers(0, 2)), next_tag(), source)
    submit_first_passes(int(rng.integers(2, 6)), [0, 1])
    if abort_ring is not None and case.next_index[abort_ring] == case.rung[abort_ring]:
        new_feedback(case, rng, abort_ring, next_tag(), earlier_slot(case, rng, next_tag()))
    if abort_ring is None:
        ring_doorbells(case, rng, {0: case.next_index[0], 1: case.next_index[1]}, 3000)
    else:
        # The other ring is sometimes still being rung when the abort comes
        other = 1 - abort_ring
        early = case.next_index[other] if rng.random() < 0.7 else case.rung[other] + 1
        ring_doorbells(case, rng, {abort_ring: case.next_index[abort_ring], other: min(early, case.next_index[other])},
                       3000)
        work = CYCLES_PER_TASK * case.pending[abort_ring]
        case.idle(int(rng.integers(100, max(200, work))))
        case.write(tc.REG_RING[abort_ring] + tc.REG_ABORT, 1)
        for _ in range(int(rng.integers(1, 3))):
            open_sources = [source for source in sources if source.feedbacks < FEEDBACK_SLOTS]
            if rng.random() < 0.5:
                source = (open_sources[int(rng.integers(0, len(open_sources)))] if open_sources
                          else earlier_slot(case, rng, next_tag()))
                new_feedback(case, rng, abort_ring, next_tag(), source)
            else:
                new_first_pass(case, rng, abort_ring, next_tag())
        if rng.random() < 0.5:
            new_first_pass(case, rng, other, next_tag())
        case.idle(int(rng.integers(0, 400)))
        ring_doorbells(case, rng, {0: case.next_index[0], 1: case.next_index[1]}, 2000)
    case.wait_completions(len(case.jobs))
    if abort_ring is not None:
        case.read(tc.REG_RING[abort_ring] + tc.REG_ABORT, 0)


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


# -----------------------------------------------------------------------------
# Registration
# -----------------------------------------------------------------------------

def register(cases, seeds=range(1, 17)):
    cases["identical_columns"] = case_identical_columns
    for number in seeds:
        cases["rnd_mix_%d" % number] = lambda case, number=number: random_mix(case, number)
