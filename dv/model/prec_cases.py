# =============================================================================
# prec_cases.py : top-level cases of precoder-weight jobs
# =============================================================================

import numpy as np

import irc_cases
import stimulus
import thm_model
import top_cases as tc

# A dB figure of the statistics record is s7.8
DB_LSB = 1.0 / 256
ZNORM_BIT = 14
READ_ERR_BIT = 12
FLAGGED_BIT = 11

# Largest error of a column power in dB against double precision
DB_TOLERANCE = 0.1

# Ignored by a precoder job and set to values that would fail a detector job
IGNORED_FIELDS = {"qm": 0xA5C3, "mask": 0, "first_sym": 9, "last_sym": 4, "floor": 0}


# -----------------------------------------------------------------------------
# Channel records of occasion 0
# -----------------------------------------------------------------------------

class Channels:
    """S of every PRB, 16 antennas by NL layers, and lambda in the N0 field.
    lam None gives lambda = NL times the noise variance at snr_db."""

    def __init__(self, rng, nl, prbs, snr_db=25.0, spread_db=10.0, lam=None):
        self.nl = nl
        self.records = {}
        for prb in prbs:
            s_re, s_im = stimulus.quantize(stimulus.rayleigh(rng, (), nl, spread_db))
            value = nl * float(stimulus.noise_variance(snr_db)) if lam is None else lam
            self.records[prb] = [s_re, s_im, *stimulus.encode_n0(value)]

    def set_lambda(self, prb, value):
        self.records[prb][2:] = stimulus.encode_n0(value)

    def copy_column(self, prb, source, target):
        s_re, s_im = self.records[prb][:2]
        s_re[:, target] = s_re[:, source]
        s_im[:, target] = s_im[:, source]

    def zero_column(self, prb, layer):
        s_re, s_im = self.records[prb][:2]
        s_re[:, layer] = 0
        s_im[:, layer] = 0

    def write(self, memory, chan_base):
        for prb, (s_re, s_im, mantissa, exponent) in self.records.items():
            record = bytearray(64 * (self.nl + 1))
            record[0:4] = (mantissa | exponent << 16).to_bytes(4, "little")
            for layer in range(self.nl):
                record[64 * (layer + 1):64 * (layer + 2)] = tc.complex_bytes(s_re[:, layer], s_im[:, layer])
            memory.write(chan_base + thm_model.CHAN_STRIDE * prb, bytes(record))

    def matrix(self, prb):
        s_re, s_im = self.records[prb][:2]
        return s_re + 1j * s_im


# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------

def descriptor(tag, nl, ranges, bases, norm=0, ignored=None, irc=0, pass_=0):
    """A precoder descriptor whose CHAN, LLR and STAT buffers have exactly
    the size the job needs. The unused buffers keep their bases with size
    zero."""
    desc = {"tag": tag, "pass": pass_, "irc": irc, "prec": 1, "norm": norm, "nl": nl,
            "qm": 0xFFFF, "mask": tc.DMRS_2_11, "first_sym": 0, "last_sym": 13, "floor": 256,
            "ranges": list(ranges)}
    desc.update(ignored or {})
    for name in thm_model.BUFFERS:
        desc[name] = (bases[name], 0)
    need = thm_model.plan_precoder(desc)["need"]
    for name in thm_model.PRECODER_BUFFERS:
        desc[name] = (bases[name], need[name])
    return desc


def precoder_job(case, ring, tag, channels, ranges, bases=None, norm=0, ignored=None):
    bases = bases or tc.job_bases(case)
    channels.write(case.memory, bases["chan"])
    case.submit(ring, descriptor(tag, channels.nl, ranges, bases, norm, ignored))
    return bases


def outputs(bases, number):
    """LLR and STAT of a further job over the same channel records."""
    job = dict(bases)
    job["llr"] = bases["llr"] + 0x0004_0000 * number
    job["stat"] = bases["stat"] + 0x0001_0000 * number
    return job


def weights(entry):
    """Weights of a task as complex (16, NL) from its expected result."""
    result = entry["result"]
    return np.asarray(result["w_re"], dtype=float) + 1j * np.asarray(result["w_im"], dtype=float)


def record_word(entry, word):
    return irc_cases.stat_words(entry)[word]


def flagged(entry):
    return bool(record_word(entry, 0) >> FLAGGED_BIT & 1)


def completion_words(job):
    return [(job["cpl"] >> (32 * word)) & 0xFFFFFFFF for word in range(16)]


def completion_db(job, nl):
    words = completion_words(job)
    values = [(words[5 + layer // 2] >> (16 * (layer % 2))) & 0xFFFF for layer in range(nl)]
    return [value - 65536 if value >= 32768 else value for value in values]


def arithmetic():
    # imported here so that the other top-level cases need only the
    # detector's modules
    import precoder
    return precoder


def double_columns(s, lam):
    """Squared norms of the columns of conj(S A^-1) in double precision."""
    a = s.conj().T @ s + lam * np.eye(s.shape[1])
    return np.sum(np.abs(np.conj(s @ np.linalg.inv(a))) ** 2, axis=0)


def check_column_db(name, job, channels):
    """The record's column powers against double precision."""
    nl = job["desc"]["nl"]
    for entry in job["tasks"]:
        prb = entry["task"]["prb"]
        mantissa, exponent = channels.records[prb][2:]
        expected = 10 * np.log10(double_columns(channels.matrix(prb), mantissa * 2.0 ** exponent))
        error = np.max(np.abs(irc_cases.stat_db(entry, nl) - expected))
        if error > DB_TOLERANCE:
            stop(name, "job %d PRB %d column power off double precision by %.3f dB" % (job["index"], prb, error))


def stop(name, message):
    raise SystemExit("%s: %s" % (name, message))


def check_flags(name, job, expected):
    """FLAGGED of every record, zero weights on each flagged PRB and
    weights on each other one, and the completion's flagged count."""
    for entry, flag in zip(job["tasks"], expected):
        task = entry["task"]
        if flagged(entry) != flag:
            stop(name, "job %d PRB %d FLAGGED is %d" % (job["index"], task["prb"], not flag))
        if flag == bool(np.any(weights(entry))):
            stop(name, "job %d PRB %d has %s weights" % (job["index"], task["prb"], "no" if not flag else "nonzero"))
    count = completion_words(job)[2] >> 16
    if count != sum(expected):
        stop(name, "job %d counts %d flagged PRBs, expected %d" % (job["index"], count, sum(expected)))


def check_means(name, job):
    """The completion's per-layer means against the records of the
    unflagged PRBs, zero when every PRB is flagged."""
    nl = job["desc"]["nl"]
    kept = [irc_cases.stat_db(entry, nl) / DB_LSB for entry in job["tasks"] if not flagged(entry)]
    expected = [thm_model.mean_db(int(round(sum(values[layer] for values in kept))), len(kept))
                for layer in range(nl)]
    if completion_db(job, nl) != expected:
        stop(name, "job %d means %s, records give %s" % (job["index"], completion_db(job, nl), expected))


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

# One layer under both normalizations over the same records. The weights
# must be conj(s)/||s|| in either within a few LSBs, and both jobs must
# write the same bytes.
SINGLE_LAYER_LSBS = 4
def case_prec_single_layer(case):
    ranges = [(0, 3)]
    channels = Channels(case.rng, 1, tc.prbs_of(ranges))
    bases = precoder_job(case, 0, 0x9C000001, channels, ranges)
    case.submit(1, descriptor(0x9C000002, 1, ranges, outputs(bases, 1), norm=1))
    case.doorbell(0)
    case.doorbell(1)
    case.wait_completions(2)

    per_layer, total = irc_cases.model_jobs(case)
    check_flags("prec_single_layer", per_layer, [False] * 4)
    for entry, other in zip(per_layer["tasks"], total["tasks"]):
        w = weights(entry)[:, 0]
        s = channels.matrix(entry["task"]["prb"])[:, 0]
        if not np.array_equal(w, weights(other)[:, 0]):
            stop("prec_single_layer", "PRB %d differs between the normalizations" % entry["task"]["prb"])
        error = np.max(np.abs(w - arithmetic().WEIGHT_ONE * np.conj(s) / np.linalg.norm(s)))
        if error > SINGLE_LAYER_LSBS:
            stop("prec_single_layer", "PRB %d weights are %.1f LSBs off conj(s)/||s||" % (entry["task"]["prb"], error))


# lambda = 0 on full-rank S at 4 and 8 layers. S^T W must be diagonal
# within the rounding of the weights.
ZF_OFF_DIAGONAL = 1e-2


def case_prec_zf_full_rank(case):
    for ring, (nl, ranges) in enumerate([(4, [(10, 13)]), (8, [(20, 23)])]):
        channels = Channels(case.rng, nl, tc.prbs_of(ranges), spread_db=0.0, lam=0.0)
        precoder_job(case, ring, 0x9C000010 + ring, channels, ranges, norm=ring)
    case.doorbell(0)
    case.doorbell(1)
    case.wait_completions(2)

    for job in irc_cases.model_jobs(case):
        check_flags("prec_zf_full_rank", job, [False] * len(job["tasks"]))
        zf_check(job, case)


def zf_check(job, case):
    chan_base = job["desc"]["chan"][0]
    nl = job["desc"]["nl"]
    for entry in job["tasks"]:
        data, _ = case.memory.read(chan_base + thm_model.CHAN_STRIDE * entry["task"]["prb"], 64 * (nl + 1))
        s_re, s_im = thm_model.channel_columns(nl, data)
        product = (s_re + 1j * s_im).T @ weights(entry)
        diagonal = np.abs(np.diag(product))
        off = np.abs(product - np.diag(np.diag(product)))
        if np.max(off) > ZF_OFF_DIAGONAL * np.min(diagonal):
            stop("prec_zf_full_rank", "job %d PRB %d: S^T W off its diagonal by %.2e of the diagonal"
                 % (job["index"], entry["task"]["prb"], np.max(off) / np.min(diagonal)))


# lambda = 0 with column 2 equal to column 0 on every other PRB: those PRBs
# flag by their pivots, the others run as zero-forcing
def case_prec_zf_rank_deficient(case):
    ranges = [(40, 45)]
    channels = Channels(case.rng, 4, tc.prbs_of(ranges), spread_db=0.0, lam=0.0)
    for prb in range(40, 46, 2):
        channels.copy_column(prb, 0, 2)
    precoder_job(case, 0, 0x9C000021, channels, ranges)
    case.doorbell(0)
    case.wait_completions(1)

    job = irc_cases.model_jobs(case)[0]
    check_flags("prec_zf_rank_deficient", job, [prb % 2 == 0 for prb in range(40, 46)])
    check_means("prec_zf_rank_deficient", job)
    for entry in job["tasks"]:
        if record_word(entry, 0) >> ZNORM_BIT & 1:
            stop("prec_zf_rank_deficient", "PRB %d is flagged by a zero norm, not its pivots" % entry["task"]["prb"])


# Two identical columns on one S, with lambda = 2^k LSB^2 for k = 0 to 28
# on PRBs 100 to 128, under both normalizations. The model flags the PRB
# at or below TWIN_FLAG times the pair's diagonal entry of T and never at
# or above TWIN_CLEAR times T's largest diagonal entry. The generator stops
# unless the flags follow both bounds and fall from set to clear once as
# lambda grows, and unless no PRB that is not flagged saturates a weight.
SWEEP_FIRST = 100
SWEEP_STEPS = 29


def case_prec_identical_sweep(case):
    ranges = [(SWEEP_FIRST, SWEEP_FIRST + SWEEP_STEPS - 1)]
    channels = Channels(case.rng, 2, tc.prbs_of(ranges), spread_db=0.0)
    base = channels.records[SWEEP_FIRST]
    base[0][:, 1] = base[0][:, 0]
    base[1][:, 1] = base[1][:, 0]
    for step in range(SWEEP_STEPS):
        prb = SWEEP_FIRST + step
        channels.records[prb] = [base[0].copy(), base[1].copy(), 0, 0]
        channels.set_lambda(prb, 2.0 ** step)
    bases = precoder_job(case, 0, 0x9C000031, channels, ranges)
    case.submit(1, descriptor(0x9C000032, 2, ranges, outputs(bases, 1), norm=1))
    case.doorbell(0)
    case.doorbell(1)
    case.wait_completions(2)

    jobs = irc_cases.model_jobs(case)
    flags = [[flagged(entry) for entry in job["tasks"]] for job in jobs]
    pattern = "".join("1" if flag else "0" for flag in flags[0])
    if flags[0] != flags[1]:
        stop("prec_identical_sweep", "the normalizations flag different PRBs")
    diagonal = float(np.sum(np.abs(channels.matrix(SWEEP_FIRST)[:, 0]) ** 2))
    for step, flag in enumerate(flags[0]):
        if flag and 2.0 ** step >= arithmetic().TWIN_CLEAR * diagonal:
            stop("prec_identical_sweep", "lambda 2^%d flags, above TWIN_CLEAR (%s)" % (step, pattern))
        if not flag and 2.0 ** step <= arithmetic().TWIN_FLAG * diagonal:
            stop("prec_identical_sweep", "lambda 2^%d does not flag, below TWIN_FLAG (%s)" % (step, pattern))
    boundary = pattern.index("0") if "0" in pattern else SWEEP_STEPS
    if boundary == 0 or "1" in pattern[boundary:]:
        stop("prec_identical_sweep", "flags over the sweep are %s" % pattern)
    for job in jobs:
        check_flags("prec_identical_sweep", job, flags[0])
        for entry in job["tasks"][boundary:]:
            if entry["result"]["wsat"]:
                stop("prec_identical_sweep", "PRB %d saturates its weights" % entry["task"]["prb"])


# Three PRBs at 8 layers, the middle one with column 3 all zero: the middle
# PRB must flag with ZNORM and zero weights, and the completion must count
# one flagged PRB and average the other two
def case_prec_zero_column(case):
    ranges = [(30, 32)]
    channels = Channels(case.rng, 8, tc.prbs_of(ranges))
    channels.zero_column(31, 3)
    precoder_job(case, 0, 0x9C000041, channels, ranges)
    case.doorbell(0)
    case.wait_completions(1)

    job = irc_cases.model_jobs(case)[0]
    check_flags("prec_zero_column", job, [False, True, False])
    check_means("prec_zero_column", job)
    if not record_word(job["tasks"][1], 0) >> ZNORM_BIT & 1:
        stop("prec_zero_column", "PRB 31 is flagged without ZNORM")


# A failed CHAN beat on each beat position of PRB 7's record in turn, one
# job per position with its own copy of the records. The CHAN base is 4 KB
# aligned, so the record's N0 beat at 4,032 is a burst of its own.
CHAN_ERR_RANGES = [(6, 8)]
CHAN_ERR_PRB = 7


def case_prec_chan_err_beats(case):
    nl = 8
    channels = Channels(case.rng, nl, tc.prbs_of(CHAN_ERR_RANGES))
    record = thm_model.CHAN_STRIDE * CHAN_ERR_PRB
    assert record % 4096 == 4096 - 64
    for beat in range(nl + 1):
        bases = tc.job_bases(case)
        precoder_job(case, beat % 2, 0x9C000050 + beat, channels, CHAN_ERR_RANGES, bases)
        case.faults.append((1, bases["chan"] + record + 64 * beat))
    case.doorbell(0)
    case.doorbell(1)
    case.wait_completions(nl + 1)

    for beat, job in enumerate(irc_cases.model_jobs(case)):
        if job["status"] != thm_model.ST_READ_ERR or job["first_failed"] != 1:
            stop("prec_chan_err_beats", "beat %d does not fail the job's second task" % beat)
        entry = job["tasks"][1]
        if not record_word(entry, 0) >> READ_ERR_BIT & 1 or not flagged(entry) or np.any(weights(entry)):
            stop("prec_chan_err_beats", "beat %d leaves PRB 7 unflagged or with weights" % beat)
        check_flags("prec_chan_err_beats", job, [False, True, False])


# A one-PRB job with lambda = 0 and a rank-deficient S, and a job whose PRBs
# are flagged by their pivots and by zero norms. Every mean must be zero.
def case_prec_all_flagged(case):
    single = Channels(case.rng, 4, [60], lam=0.0)
    single.copy_column(60, 1, 3)
    precoder_job(case, 0, 0x9C000061, single, [(60, 60)])
    ranges = [(61, 64)]
    channels = Channels(case.rng, 3, tc.prbs_of(ranges))
    channels.set_lambda(61, 0.0)
    channels.copy_column(61, 0, 1)
    channels.zero_column(62, 2)
    channels.zero_column(63, 0)
    channels.zero_column(63, 1)
    channels.zero_column(63, 2)
    channels.set_lambda(64, 0.0)
    channels.copy_column(64, 2, 0)
    precoder_job(case, 1, 0x9C000062, channels, ranges, norm=1)
    case.doorbell(0)
    case.doorbell(1)
    case.wait_completions(2)

    for job in irc_cases.model_jobs(case):
        check_flags("prec_all_flagged", job, [True] * len(job["tasks"]))
        if any(completion_db(job, 8)) or job["status"] != thm_model.ST_DONE:
            stop("prec_all_flagged", "job %d has a nonzero mean or a status" % job["index"])


# Eight layers over five separate ranges, PRB 0 and PRB 272 among them, with
# every ignored field of the descriptor at a value that fails a detector job
# and the unused buffers misaligned
NONCONTIG_RANGES = [(0, 1), (17, 17), (90, 94), (200, 203), (271, 272)]


def case_prec_noncontig_nl8(case):
    channels = Channels(case.rng, 8, tc.prbs_of(NONCONTIG_RANGES))
    bases = tc.job_bases(case)
    for name in ("y", "mf", "prior"):
        bases[name] += 8
    precoder_job(case, 0, 0x9C000071, channels, NONCONTIG_RANGES, bases, ignored=IGNORED_FIELDS)
    case.doorbell(0)
    case.wait_completions(1)

    job = irc_cases.model_jobs(case)[0]
    order = [entry["task"]["prb"] for entry in job["tasks"]]
    if job["status"] != thm_model.ST_DONE or order != tc.prbs_of(NONCONTIG_RANGES):
        stop("prec_noncontig_nl8", "the job does not run its PRBs in range order")
    check_flags("prec_noncontig_nl8", job, [False] * len(job["tasks"]))
    check_means("prec_noncontig_nl8", job)
    check_column_db("prec_noncontig_nl8", job, channels)


# Layers 20 dB apart at 8 and 3 layers. Per layer every column has the
# power of WEIGHT_ONE squared. In total every PRB has NL times that power,
# and its column powers stand in the ratios of the record's column powers
# in dB. A PRB that saturates a weight is left out of the power checks, and
# the record's column powers must be those of double precision.
POWER_TOLERANCE = 1e-3
# Two record values, each within 0.04 dB of 10 log10 and rounded to 1/256 dB
RATIO_TOLERANCE = 10.0 ** (2 * (0.04 + 1 / 512) / 10) - 1


def norm_case(case, norm, tag):
    every = []
    for ring, (nl, ranges) in enumerate([(8, [(50, 57)]), (3, [(150, 153), (160, 161)])]):
        channels = Channels(case.rng, nl, tc.prbs_of(ranges), spread_db=20.0)
        precoder_job(case, ring, tag + ring, channels, ranges, norm=norm)
        every.append(channels)
    case.doorbell(0)
    case.doorbell(1)
    case.wait_completions(2)
    jobs = irc_cases.model_jobs(case)
    name = "prec_norm_total" if norm else "prec_norm_layer"
    for job, channels in zip(jobs, every):
        check_flags(name, job, [False] * len(job["tasks"]))
        check_column_db(name, job, channels)
    return [(job, [entry for entry in job["tasks"] if not entry["result"]["wsat"]]) for job in jobs]


def case_prec_norm_layer(case):
    unit = float(arithmetic().WEIGHT_ONE) ** 2
    for job, entries in norm_case(case, 0, 0x9C000081):
        for entry in entries:
            error = np.max(np.abs(np.sum(np.abs(weights(entry)) ** 2, axis=0) / unit - 1))
            if error > POWER_TOLERANCE:
                stop("prec_norm_layer", "job %d PRB %d column power off one by %.2e"
                     % (job["index"], entry["task"]["prb"], error))


def case_prec_norm_total(case):
    unit = float(arithmetic().WEIGHT_ONE) ** 2
    for job, entries in norm_case(case, 1, 0x9C000091):
        nl = job["desc"]["nl"]
        for entry in entries:
            power = np.sum(np.abs(weights(entry)) ** 2, axis=0)
            share = np.sum(power) / (nl * unit)
            if abs(share - 1) > POWER_TOLERANCE:
                stop("prec_norm_total", "job %d PRB %d power is %.5f of NL" % (job["index"], entry["task"]["prb"], share))
            expected = 10.0 ** (irc_cases.stat_db(entry, nl) / 10)
            ratio = (power / power[0]) / (expected / expected[0])
            if np.max(np.abs(ratio - 1)) > RATIO_TOLERANCE:
                stop("prec_norm_total", "job %d PRB %d column ratios off by %.2e"
                     % (job["index"], entry["task"]["prb"], np.max(np.abs(ratio - 1))))


# Precoder jobs between first-pass, feedback and IRC jobs of both passes on
# both rings, rung at once
def case_prec_mixed_rings(case):
    ranges = [(70, 73)]
    slot = tc.Slot(case.rng, [4, 4, 6], tc.prbs_of(ranges), tc.DMRS_2_11)
    tc.first_pass(case, 0, 0x9C0000A1, slot, ranges)
    precoder_job(case, 0, 0x9C0000A2, Channels(case.rng, 8, range(80, 86)), [(80, 85)])
    irc_slot = irc_cases.IrcSlot(case.rng, [2, 8], tc.prbs_of(ranges), tc.DMRS_2_3, interferers=2)
    irc_cases.first_pass(case, 0, 0x9C0000A3, irc_slot, ranges)
    precoder_job(case, 0, 0x9C0000A4, Channels(case.rng, 2, range(86, 90)), [(86, 89)], norm=1)

    earlier = tc.Slot(case.rng, [8, 2], tc.prbs_of(ranges), tc.DMRS_2_11)
    tc.feedback(case, 1, 0x9C0000B1, earlier, ranges, tc.previous_slot(case, ranges, earlier))
    precoder_job(case, 1, 0x9C0000B2, Channels(case.rng, 4, range(100, 105)), [(100, 101), (103, 104)])
    earlier_irc = irc_cases.IrcSlot(case.rng, [6, 4], tc.prbs_of(ranges), tc.DMRS_2_11)
    irc_cases.feedback(case, 1, 0x9C0000B3, earlier_irc, ranges,
                       tc.previous_slot(case, ranges, earlier_irc, irc=1))
    precoder_job(case, 1, 0x9C0000B4, Channels(case.rng, 1, range(110, 113)), [(110, 112)], norm=1)
    case.doorbell(0)
    case.doorbell(1)
    case.wait_completions(8)

    for job in irc_cases.model_jobs(case):
        if job["status"] != thm_model.ST_DONE or not job["tasks"]:
            stop("prec_mixed_rings", "job %d of ring %d does not run" % (job["index"], job["ring"]))


# Ring 0 aborted 6,000 cycles into a precoder job of 80 PRBs with a second
# one queued, while ring 1 runs the next slot's first pass
def case_prec_abort(case):
    ranges = [(0, 79)]
    channels = Channels(case.rng, 8, tc.prbs_of(ranges))
    bases = precoder_job(case, 0, 0x9C0000C1, channels, ranges)
    case.submit(0, descriptor(0x9C0000C2, 8, ranges, outputs(bases, 1), norm=1))
    slot = tc.Slot(case.rng, [6, 6, 6, 6], tc.prbs_of([(0, 39)]), tc.DMRS_2_11)
    tc.first_pass(case, 1, 0x9C0000C3, slot, [(0, 39)])
    case.doorbell(0)
    case.doorbell(1)
    case.idle(6000)
    case.write(tc.REG_RING[0] + tc.REG_ABORT, 1)
    case.wait_completions(3)
    case.read(tc.REG_RING[0] + tc.REG_ABORT, 0)


# Precoder jobs on both rings beside a first pass, reset 4,000 cycles after
# the doorbells with precoder tasks in every stage, then the rings are
# programmed again and every job runs to completion
def case_prec_reset_traffic(case):
    precoder_job(case, 0, 0x9C0000D1, Channels(case.rng, 8, range(0, 40)), [(0, 39)])
    precoder_job(case, 1, 0x9C0000D2, Channels(case.rng, 4, range(40, 70)), [(40, 69)], norm=1)
    ranges = [(100, 109)]
    slot = tc.Slot(case.rng, [8] * 4, tc.prbs_of(ranges), tc.DMRS_2_11)
    tc.first_pass(case, 1, 0x9C0000D3, slot, ranges)
    case.doorbell(0)
    case.doorbell(1)
    case.idle(4000)
    case.reset(4)
    case.setup()
    case.doorbell(0)
    case.doorbell(1)
    case.wait_completions(3)


# Descriptors of precoder jobs that fail, then good ones whose ignored
# fields and unused buffers would fail a detector job
def case_prec_desc_errors(case):
    ranges = [(120, 123)]
    channels = Channels(case.rng, 4, tc.prbs_of(ranges))
    good = tc.job_bases(case)
    channels.write(case.memory, good["chan"])
    tag = [0x9C0000E0]
    expected = []

    def submit(failure, change=(), nl=4, job_ranges=ranges, **fields):
        tag[0] += 1
        desc = descriptor(tag[0], nl, job_ranges, good, **fields)
        for name, base_delta, size_delta in change:
            base, size = desc[name]
            desc[name] = (base + base_delta, size + size_delta)
        case.submit(0, desc)
        expected.append([failure] if failure else [])

    submit("prec_mode", irc=1)
    submit("prec_mode", pass_=1)
    submit("prec_mode", irc=1, pass_=1)
    submit("size_llr", [("llr", 0, -1)])
    submit("size_chan", [("chan", 0, -1)])
    submit("size_stat", [("stat", 0, -1)])
    submit("align_llr", [("llr", 32, 0)])
    submit("align_chan", [("chan", 16, 0)])
    submit("align_stat", [("stat", 32, 0)])
    submit("nl", nl=0)
    submit("nl", nl=9)
    submit("range", job_ranges=[(270, 273)])
    submit("range_order", job_ranges=[(120, 121), (121, 123)])
    unused = [("y", 8, 0), ("mf", 16, 0), ("prior", 24, 0)]
    submit(None, unused, ignored=IGNORED_FIELDS)
    submit(None, [("llr", 0, 63)], norm=1)

    # NORM is read only with PREC, so a first pass with NORM set runs as a
    # first pass
    slot = tc.Slot(case.rng, [2, 4], tc.prbs_of(ranges), tc.DMRS_2_11)
    detector = tc.job_bases(case)
    slot.write(case.memory, detector["y"], detector["chan"])
    desc = case.descriptor(tag[0] + 1, 0, slot.orders, ranges, slot.mask, (0, 13), detector)
    desc["norm"] = 1
    case.submit(0, desc)
    expected.append([])
    case.doorbell(0)
    case.wait_completions(len(expected))

    jobs = irc_cases.model_jobs(case)
    for job, failures in zip(jobs, expected):
        if job["failures"] != failures:
            stop("prec_desc_errors", "job %d fails %s, expected %s" % (job["index"], job["failures"], failures))
    if jobs[-1]["desc"]["prec"] or [entry["task"]["nre"] for entry in jobs[-1]["tasks"]] != [72] * 8:
        stop("prec_desc_errors", "the first pass with NORM set does not run as a first pass")


# Exactly sized weight and statistics buffers. A job of 3 layers and 5 PRBs
# has its weights end on a 4 KB boundary, where the weights of two jobs of
# 8 layers and 8 PRBs follow, one 4 KB page each, the first on the other
# ring. The
# STAT buffers follow one another at the next 64-byte boundary, so the
# first one ends in the middle of a beat.
def case_prec_write_outside(case):
    bases = tc.job_bases(case)
    page = bases["llr"] + 0x1000
    jobs = [(1, 3, [(150, 154)]), (0, 8, [(130, 137)]), (1, 8, [(140, 147)])]
    stat = bases["stat"]
    for number, (ring, nl, ranges) in enumerate(jobs):
        channels = Channels(case.rng, nl, tc.prbs_of(ranges))
        count = len(tc.prbs_of(ranges))
        job = dict(bases)
        job["llr"] = page - thm_model.WEIGHT_BYTES * nl * count if number == 0 else page + 0x1000 * (number - 1)
        job["stat"] = stat
        stat += 64 * ((32 * count + 63) // 64)
        precoder_job(case, ring, 0x9C0000F1 + number, channels, ranges, job, norm=number % 2)
    case.doorbell(0)
    case.doorbell(1)
    case.wait_completions(len(jobs))

    for job in irc_cases.model_jobs(case):
        for name in ("llr", "stat"):
            base, size = job["desc"][name]
            beats = [(address, mask) for entry in job["tasks"] for address, _, mask in entry["writes"]
                     if base - 64 < address < base + size]
            first = min(address + (mask & -mask).bit_length() - 1 for address, mask in beats)
            last = max(address + mask.bit_length() for address, mask in beats)
            if job["status"] != thm_model.ST_DONE or (first, last) != (base, base + size):
                stop("prec_write_outside", "job %d writes %x to %x of %s, its buffer is %x to %x"
                     % (job["index"], first, last, name, base, base + size))


# -----------------------------------------------------------------------------
# Throughput runs
# -----------------------------------------------------------------------------

FULL_BAND = [(0, thm_model.NPRB - 1)]


# A precoder job of 273 PRBs at NL = 8 alone
def case_prec_full_band(case):
    channels = Channels(case.rng, 8, tc.prbs_of(FULL_BAND))
    precoder_job(case, 0, 0x9C000101, channels, FULL_BAND)
    case.doorbell(0)
    case.wait_completions(1)


# The first pass of the reference slot on ring 0 and a precoder job at
# NL = 8 over PRBs 0 to prbs - 1 on ring 1, both rung at once
def prec_slot(case, prbs):
    current = tc.Slot(case.rng, [8] * 8, tc.prbs_of(FULL_BAND), tc.DMRS_2_11, snr_db=30.0, spread_db=6.0)
    tc.first_pass(case, 0, 0x9C000111, current, FULL_BAND)
    ranges = [(0, prbs - 1)]
    precoder_job(case, 1, 0x9C000112, Channels(case.rng, 8, tc.prbs_of(ranges)), ranges)
    case.doorbell(0)
    case.doorbell(1)
    case.wait_completions(2)


SLOT_MIX_PRBS = 136


def case_prec_slot_mix(case):
    prec_slot(case, SLOT_MIX_PRBS)


CASES = {
    "prec_single_layer": case_prec_single_layer,
    "prec_zf_full_rank": case_prec_zf_full_rank,
    "prec_zf_rank_deficient": case_prec_zf_rank_deficient,
    "prec_identical_sweep": case_prec_identical_sweep,
    "prec_zero_column": case_prec_zero_column,
    "prec_chan_err_beats": case_prec_chan_err_beats,
    "prec_all_flagged": case_prec_all_flagged,
    "prec_noncontig_nl8": case_prec_noncontig_nl8,
    "prec_norm_layer": case_prec_norm_layer,
    "prec_norm_total": case_prec_norm_total,
    "prec_mixed_rings": case_prec_mixed_rings,
    "prec_abort": case_prec_abort,
    "prec_reset_traffic": case_prec_reset_traffic,
    "prec_desc_errors": case_prec_desc_errors,
    "prec_write_outside": case_prec_write_outside,
    "prec_full_band": case_prec_full_band,
    "prec_slot_mix": case_prec_slot_mix,
}


def register(cases, name=""):
    """Adds the cases of this file. prec_slot_share_N is the slot with its
    precoder job over N PRBs, for N from 1 to 273."""
    cases.update(CASES)
    prefix, _, number = name.rpartition("_")
    if prefix == "prec_slot_share" and number.isdigit() and 1 <= int(number) <= thm_model.NPRB:
        cases[name] = lambda case: prec_slot(case, int(number))
