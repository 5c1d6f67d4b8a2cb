#!/usr/bin/env python3
# =============================================================================
# vectors.py : unit and top-level vector generator
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import arrays
import double_model
import irc
import ldl
import precoder
import stimulus
import thm_model
from fixedpoint import hexfield
from formats import (QM_BITS, TOKEN_BITS, SOLVE_BITS, bytes_per_re, pack_token,
                     pack_solve_token, pack_complex, pack_vector, pack_pset, pack_cov_record, pack_wset,
                     pack_columns, COV_OFFSET)


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------

class VectorFile:
    def __init__(self, directory, name):
        self.path = os.path.join(directory, name)
        self.lines = []
        self.count = 0

    def transaction(self, *lines):
        self.count += 1
        self.lines.extend(lines)

    def write(self):
        with open(self.path, "w") as handle:
            handle.write("%x\n" % self.count)
            for text in self.lines:
                handle.write(text + "\n")


def fields(*pairs):
    return " ".join(hexfield(value, width) for value, width in pairs)


# -----------------------------------------------------------------------------
# Random tasks
# -----------------------------------------------------------------------------

class TaskSource:
    """Random but consistent task tokens, grouped into jobs."""

    def __init__(self, rng, feedback_share):
        self.rng = rng
        self.feedback_share = feedback_share
        self.left = 0
        self.job = None

    def _new_job(self):
        rng = self.rng
        self.left = int(rng.integers(1, 6))
        self.job = {
            "ctx": int(rng.integers(0, 4)),
            "pass": int(rng.random() < self.feedback_share),
            "seq": 0,
            "mf_base": int(rng.integers(0, 1 << 20)) * 64,
            "llr_next": int(rng.integers(0, 1 << 24)),
            "stat_next": int(rng.integers(0, 1 << 20)) * 32,
        }

    def next(self, nl=None, nsym=None, qm=None, feedback=None):
        rng = self.rng
        if self.left == 0:
            self._new_job()
        job = self.job
        if feedback is not None:
            job["pass"] = int(feedback)
        nl = int(rng.integers(1, 9)) if nl is None else nl
        nsym = int(rng.integers(1, 13)) if nsym is None else nsym
        if qm is None:
            qm = 0
            for layer in range(8):
                qm |= int(rng.integers(0, 4)) << (2 * layer)
        occ = int(rng.integers(0, 4))
        prb = int(rng.integers(0, 273))
        rank = int(rng.integers(0, 14 - nsym))
        bpr = bytes_per_re(qm, nl)
        task = {
            "ctx": job["ctx"], "pass": job["pass"],
            "first": int(job["seq"] == 0), "last": int(self.left == 1), "err": 0,
            "occ": occ, "prb": prb, "nl": nl, "nsym": nsym, "nre": 12 * nsym,
            "qm": qm, "bpr": bpr, "seq": job["seq"],
            "mfa": job["mf_base"] + (273 * occ + prb) * 4992 + 12 * rank * 32,
            "llra": job["llr_next"], "sta": job["stat_next"],
        }
        job["seq"] += 1
        job["llr_next"] += 12 * nsym * bpr
        job["stat_next"] += 32
        self.left -= 1
        return task


def qm_list(task):
    return [QM_BITS[(task["qm"] >> (2 * k)) & 3] for k in range(task["nl"])]


def full_spread_gains(rng, nl, spread_db):
    """Layer gains in dB drawn over spread_db, with one layer at each end."""
    gains = rng.uniform(-spread_db / 2, spread_db / 2, size=nl)
    if nl >= 2:
        strong, weak = rng.choice(nl, size=2, replace=False)
        gains[strong] = spread_db / 2
        gains[weak] = -spread_db / 2
    return gains


def random_segment(rng, task, snr_db=None, spread_db=None, columns=None, fade_db=None, full_spread=False):
    """Channel, samples and N0 of one segment in the sample domain. A fade
    scales H down while N0 stays at the level of the unfaded channel. With
    full_spread, the strongest and the weakest layer lie spread_db apart."""
    nl = task["nl"]
    snr_db = rng.uniform(0, 40) if snr_db is None else snr_db
    spread_db = rng.uniform(0, 20) if spread_db is None else spread_db
    if fade_db is None:
        fade_db = rng.uniform(30, 80) if rng.random() < 0.1 else 0.0
    if full_spread:
        h = stimulus.rayleigh(rng, (), nl, 0.0) * stimulus.layer_gains(full_spread_gains(rng, nl, spread_db))
    else:
        h = stimulus.rayleigh(rng, (), nl, spread_db)
    h = h * 10.0 ** (-fade_db / 20)
    if columns == "identical" and nl >= 2:
        first = int(rng.integers(0, nl - 1))
        h[:, first + 1] = h[:, first]
    elif columns == "equal":
        h[:, :] = h[:, :1]
    h_re, h_im = stimulus.quantize(h)
    h_q = h_re + 1j * h_im
    n0 = float(stimulus.noise_variance(snr_db))
    n0_mant, n0_exp = stimulus.encode_n0(n0, rng)
    n0_q = n0_mant * 2.0 ** n0_exp
    index, symbols, y = stimulus.transmit(rng, h_q, qm_list(task), task["nre"], n0_q)
    if columns == "equal":
        index[:] = index[:, :1]
        symbols[:] = symbols[:, :1]
        y = (symbols[:, :1] * nl) @ h_q[:, :1].T
    y_re, y_im = stimulus.quantize(y)
    return {"h_re": h_re, "h_im": h_im, "n0_mant": n0_mant, "n0_exp": n0_exp,
            "y_re": y_re, "y_im": y_im, "index": index, "symbols": symbols}


def channel_beats(segment, nl):
    beats = [segment["n0_mant"] | segment["n0_exp"] << 16]
    for layer in range(nl):
        word = 0
        for stream in range(16):
            word |= pack_complex(segment["h_re"][stream, layer], segment["h_im"][stream, layer]) << (32 * stream)
        beats.append(word)
    return beats


def sample_beats(segment):
    beats = []
    for re_index in range(segment["y_re"].shape[0]):
        word = 0
        for stream in range(16):
            word |= pack_complex(segment["y_re"][re_index, stream], segment["y_im"][re_index, stream]) << (32 * stream)
        beats.append(word)
    return beats


# -----------------------------------------------------------------------------
# Array A
# -----------------------------------------------------------------------------

def mfg_task(task, chan, samples):
    """chan and samples are lists of (err, beat). Returns the output token,
    block exponent, N0~, T~ upper entries, H^H y~ per RE and the count."""
    nl = task["nl"]
    chan_bytes = b"".join(beat.to_bytes(64, "little") for _, beat in chan)
    sample_bytes = [beat.to_bytes(64, "little") for _, beat in samples]
    front = thm_model.array_a_task(nl, chan_bytes, sample_bytes)
    out = dict(task)
    out["err"] = int(task["err"] or any(err for err, _ in chan) or any(err for err, _ in samples))
    entries = [(int(front["tt_re"][i, j]), int(front["tt_im"][i, j])) for i in range(nl) for j in range(i, nl)]
    hhy = []
    if task["pass"] == 0:
        hhy = [(front["b_re"][r], front["b_im"][r]) for r in range(task["nre"])]
    return out, front["bexp"], front["n0t"], entries, hhy, front["fsat"]


def gen_mfg(args, rng):
    if args.case in IRC_CASES:
        gen_mfg_irc(args, rng)
        return
    if args.case in PREC_CASES:
        gen_mfg_prec(args, rng)
        return
    source = TaskSource(rng, feedback_share=0.2)
    files = {name: VectorFile(args.out, name) for name in ("mfg_in.txt", "mfg_gram.txt", "mfg_hhy.txt")}
    for index in range(args.count):
        task = case_task(args.case, source, index)
        segment = random_segment(rng, task, **case_segment(args.case, rng))
        chan = [(0, beat) for beat in channel_beats(segment, task["nl"])]
        samples = [(0, beat) for beat in sample_beats(segment)] if task["pass"] == 0 else []
        if args.case == "read_err" and rng.random() < 0.5:
            where = int(rng.integers(0, len(chan) + len(samples)))
            if where < len(chan):
                chan[where] = (1, 0)
            else:
                samples[where - len(chan)] = (1, 0)

        out, s, n0t, entries, hhy, fsat = mfg_task(task, chan, samples)

        files["mfg_in.txt"].transaction(
            hexfield(pack_token(task), TOKEN_BITS),
            *[fields((err, 1), (beat, 512)) for err, beat in chan + samples])
        files["mfg_gram.txt"].transaction(
            fields((pack_token(out), TOKEN_BITS), (s, 6), (n0t, 24)),
            *[fields((re & 0xFFFFFF | (im & 0xFFFFFF) << 24, 48)) for re, im in entries])
        files["mfg_hhy.txt"].transaction(
            fields((fsat, 16), (len(hhy), 8)),
            *[hexfield(pack_vector(re, im), 256) for re, im in hhy])
    for handle in files.values():
        handle.write()


# -----------------------------------------------------------------------------
# Array A in IRC mode
# -----------------------------------------------------------------------------

IRC_MF_STRIDE = 5376
IRC_RECORD = 4992
MFG_IRC_KINDS = ("plain", "plain_feedback", "whiten", "whiten_flagged", "record", "record_flagged")
MFG_IRC_SHARES = (0.15, 0.1, 0.4, 0.1, 0.15, 0.1)


def mfg_irc_task(rng, source, kind):
    """A task of the given kind with its RANK field, and for an IRC task
    the IRC bit, the MF address of the IRC stride and its record address."""
    task = source.next(feedback=kind in ("plain_feedback", "record", "record_flagged"))
    rank = int(rng.integers(0, 13 - task["nsym"]))
    segment = (task["mfa"] - source.job["mf_base"]) // 4992
    task["rank"] = rank
    if kind in ("plain", "plain_feedback"):
        task["mfa"] = source.job["mf_base"] + 4992 * segment + 384 * rank
        return task, None
    task["irc"] = 1
    record = source.job["mf_base"] + IRC_MF_STRIDE * segment + IRC_RECORD
    task["mfa"] = record - IRC_RECORD + 384 * rank
    return task, record


def mfg_irc_lines(rng, source, kind):
    """One task of the given kind: the token, the channel and sample beats,
    the Gram values, the H^H y vectors and, for an IRC first-pass task,
    Whiten's answer and the record as lines of mfg_irc.txt."""
    task, record = mfg_irc_task(rng, source, kind)
    nl = task["nl"]
    irc_lines = []
    cflag = 0

    if record is None:
        segment = random_segment(rng, task)
        chan = [(0, beat) for beat in channel_beats(segment, nl)]
        samples = [(0, beat) for beat in sample_beats(segment)] if task["pass"] == 0 else []
        out, s, n0t, entries, hhy, fsat = mfg_task(task, chan, samples)
    else:
        segment = irc_segment(rng, task)
        if kind.endswith("flagged"):
            segment["cov_err"] = True
        chan = [(0, beat) for beat in channel_beats(segment, nl)]
        samples = [(0, beat) for beat in sample_beats(segment)] if task["pass"] == 0 else []
        front = thm_model.irc_front_task(nl, irc_channel_bytes(segment, nl),
                                         [beat.to_bytes(64, "little") for _, beat in samples],
                                         segment["cov_err"])
        white = front["white"]
        beats = [int.from_bytes(front["record"][64 * k:64 * k + 64], "little") for k in range(6)]
        out = dict(task)
        s, n0t, cflag = front["bexp"], front["n0t"], front["cflag"]
        entries = [(int(front["tt_re"][i, j]), int(front["tt_im"][i, j]))
                   for i in range(nl) for j in range(i, nl)]
        if task["pass"]:
            chan = [(0, beat) for beat in beats]
            hhy, fsat = [], 0
        else:
            hhy = [(front["b_re"][r], front["b_im"][r]) for r in range(task["nre"])]
            fsat = front["fsat"]
            if int(white["xsat"]) >> 10:
                raise SystemExit("%d Whiten saturations pass the 10 bits of the port" % int(white["xsat"]))
            irc_lines = ([fields((int(white["kx"]), 6), (int(white["xsat"]), 10), (n0t, 24), (s, 6),
                                 (cflag, 1))] +
                         [hexfield(word, 512) for word in pack_columns(white["x_re"], white["x_im"])] +
                         [fields((re & 0xFFFFFF | (im & 0xFFFFFF) << 24, 48)) for re, im in entries] +
                         [hexfield(record, 40)] + [hexfield(beat, 512) for beat in beats])
    return task, chan, samples, out, s, n0t, entries, hhy, fsat, cflag, irc_lines


def write_mfg_task(files, task, chan, samples, out, s, n0t, entries, hhy, fsat, extra=()):
    """The lines of one task in mfg_in.txt, mfg_gram.txt and mfg_hhy.txt.
    extra holds the further fields of the Gram line."""
    files["mfg_in.txt"].transaction(
        hexfield(pack_token(task), TOKEN_BITS),
        *[fields((err, 1), (beat, 512)) for err, beat in chan + samples])
    files["mfg_gram.txt"].transaction(
        fields((pack_token(out), TOKEN_BITS), (s, 6), (n0t, 24), *extra),
        *[fields((re & 0xFFFFFF | (im & 0xFFFFFF) << 24, 48)) for re, im in entries])
    files["mfg_hhy.txt"].transaction(
        fields((fsat, 16), (len(hhy), 8)),
        *[hexfield(pack_vector(re, im), 256) for re, im in hhy])


def gen_mfg_irc(args, rng):
    """Array A on tasks with and without IRC. For an IRC first-pass task the
    vectors hold Whiten's answer (X~, T~_w and its side values) for the
    testbench's stand-in of array B, and the whitened Gram record that
    array A writes ahead of G y. A flagged kind fails a COV beat, which
    zeroes R."""
    source = TaskSource(rng, feedback_share=0.0)
    names = ("mfg_in.txt", "mfg_gram.txt", "mfg_hhy.txt", "mfg_irc.txt")
    files = {name: VectorFile(args.out, name) for name in names}
    for index in range(args.count):
        pick = index if index < len(MFG_IRC_KINDS) else int(rng.choice(len(MFG_IRC_KINDS), p=MFG_IRC_SHARES))
        kind = MFG_IRC_KINDS[pick]
        task, chan, samples, out, s, n0t, entries, hhy, fsat, cflag, irc_lines = mfg_irc_lines(rng, source, kind)
        write_mfg_task(files, task, chan, samples, out, s, n0t, entries, hhy, fsat)
        files["mfg_irc.txt"].transaction(fields((pick, 4), (cflag, 1)), *irc_lines)
    for handle in files.values():
        handle.write()


# -----------------------------------------------------------------------------
# Corner cases shared by the unit generators
# -----------------------------------------------------------------------------

PREC_RE = 16
PREC_TRIES = 50
PREC_RATE_PRBS = 24
UNIT_CASES = ("random", "single_layer", "identical_columns", "equal_columns", "read_err", "floor_variance",
              "saturated_priors", "faded", "full_layers", "pivot_edge", "pivot_low", "spread20", "weak_layer",
              "q_hold")


def case_task(case, source, index):
    if case == "single_layer":
        return source.next(nl=1)
    if case == "identical_columns":
        return source.next(nl=int(source.rng.integers(2, 9)), feedback=False)
    if case == "equal_columns":
        code = int(source.rng.integers(0, 4))
        return source.next(nl=8, qm=code * 0x5555, feedback=False)
    if case in ("saturated_priors", "floor_variance"):
        return source.next(feedback=True)
    if case == "full_layers":
        return source.next(nl=8)
    if case == "pivot_low":
        return source.next(nl=2 + (index // 3) % 2)
    if case in ("spread20", "weak_layer"):
        return source.next(nl=int(source.rng.integers(2, 9)))
    if case == "q_hold":
        nl, feedback = Q_HOLD_KINDS[index]
        return source.next(nl=nl, feedback=bool(feedback))
    return source.next()


def pair_sequence(kinds):
    """A de Bruijn sequence of order 2, closed, in which every ordered pair
    of the kinds 0 to kinds - 1 follows once."""
    sequence = []
    digits = [0, 0, 0]

    def extend(t, p):
        if t > 2:
            if 2 % p == 0:
                sequence.extend(digits[1:p + 1])
            return
        digits[t] = digits[t - p]
        extend(t + 1, p)
        for j in range(digits[t - p] + 1, kinds):
            digits[t] = j
            extend(t + 1, t)

    extend(1, 1)
    return sequence + sequence[:1]


# (NL, feedback) of the q_hold tasks. A first-pass task of two layers behind
# one of eight has its q ready while S of the eight layers is still in the
# lanes, so the first 40 tasks alternate the two. Every ordered pair of NL
# and pass then follows once, for the timing of each tail against the task
# behind it.
Q_HOLD_KINDS = ([(8, (index // 2) % 2) if index % 2 == 0 else (2, 0) for index in range(40)] +
                [(kind % 8 + 1, kind // 8) for kind in pair_sequence(16)])


def case_segment(case, rng):
    if case == "identical_columns":
        return {"snr_db": 40.0, "columns": "identical", "fade_db": 0.0}
    if case == "equal_columns":
        return {"snr_db": 40.0, "columns": "equal", "fade_db": 0.0}
    if case == "faded":
        return {"fade_db": float(rng.uniform(30, 80))}
    if case == "spread20":
        return {"spread_db": 20.0, "full_spread": True, "fade_db": 0.0}
    return {}


# -----------------------------------------------------------------------------
# LDL unit and array B
# -----------------------------------------------------------------------------

def solve_fields(result, pset_index, bexp):
    return {"pset": pset_index, "flag": result["flag"], "bexp": bexp,
            "sinrm": result["sinrm"], "sinre": result["sinre"], "db": result["db"]}


def random_variances(rng, nl, case):
    if case == "floor_variance":
        return np.full(nl, 256, dtype=np.int64)
    variance = np.round(2.0 ** rng.uniform(-6, 0, size=nl) * 2 ** 14).astype(np.int64)
    pick = rng.random(nl)
    variance[pick < 0.03] = 0
    variance[(pick >= 0.03) & (pick < 0.06)] = 1
    return variance


# Saturated layers of the spread20 sets: the weakest layer by T~, the
# strongest and a random one in turn, each at a floor of 1 LSB or 1/64
SATURATED_TURNS = ("weakest", "strongest", "random")
SATURATED_FLOORS = (1, 256)


def saturated_layers(rng, tt_re, turn):
    """Layers whose priors are saturated, and the floor that their variance
    takes. One task in four saturates a second layer as well."""
    nl = tt_re.shape[0]
    diagonal = np.diagonal(tt_re)
    kind = SATURATED_TURNS[turn % len(SATURATED_TURNS)]
    if kind == "weakest":
        layers = {int(np.argmin(diagonal))}
    elif kind == "strongest":
        layers = {int(np.argmax(diagonal))}
    else:
        layers = {int(rng.integers(0, nl))}
    if rng.random() < 0.25:
        layers.add(int(rng.integers(0, nl)))
    return sorted(layers), int(rng.choice(SATURATED_FLOORS)), kind


class SpreadTally:
    """What a spread20 set holds. The generator stops unless the set has
    both passes, layer exponents at least 3 apart within an unflagged task,
    and unflagged feedback tasks with the weakest and with the strongest
    layer saturated."""

    def __init__(self, unit):
        self.unit = unit
        self.passes = set()
        self.widest = 0
        self.kinds = set()
        self.flagged = 0

    def add(self, task, result, kind=None):
        self.passes.add(task["pass"])
        if result["flag"]:
            self.flagged += 1
            return
        exponents = result["pset"]["u"][:task["nl"]]
        self.widest = max(self.widest, max(exponents) - min(exponents))
        if kind is not None:
            self.kinds.add(kind)

    def check(self):
        missing = []
        if self.passes != {0, 1}:
            missing.append("both passes")
        if self.widest < 3:
            missing.append("layer exponents 3 apart (widest %d)" % self.widest)
        for kind in ("weakest", "strongest"):
            if kind not in self.kinds:
                missing.append("the %s layer saturated" % kind)
        if missing:
            raise SystemExit("%s spread20 set lacks %s" % (self.unit, ", ".join(missing)))


# Targets of the weak_layer sets: the weak layer's diagonal entry a_kk of A
# in W (lowest, highest), whether the strongest layer takes E to 20, and
# whether the weak layer is layer 0, whose pivot is a_kk exactly. An
# unflagged u_k = 6 needs E = 20 and a_kk in 256 to 511. Below 128 the
# exponent before its limit is 7 or more, and below 256 the pivot flags the
# task.
WEAK_TURNS = ((256, 256, True, True), (511, 511, True, False), (512, 512, True, False),
              (257, 510, True, False), (255, 255, True, True), (32, 127, True, False),
              (256, 511, False, False), (513, 2047, True, False), (8, 31, True, False))
WEAK_EXPONENT = 26
WEAK_MIN_COUNTS = {"u = 6": 8, "u = 6 at a_kk = 256": 1, "u = 6 at a_kk = 511": 1, "u = 5 at a_kk = 512": 1,
                   "limit acting": 4}


def diagonal_in_w(tt_re, n0t, prior, k):
    """a_kk and E of the LDL chapter, section 2.3"""
    t_w = [ldl.sat(ldl.rnd(int(tt_re[j, j]), ldl.IN_SHIFT), ldl.W_FRAC + 2) for j in range(tt_re.shape[0])]
    top = max(t_w) + ldl.rnd(int(n0t), ldl.IN_SHIFT)
    return t_w[k] + prior, ldl.msb(max(top, 1))


def tune_column(h_re, h_im, layer, accept, goal):
    """Changes the one component of a column of H whose change gives the
    lowest score of accept, and returns the new H, or None where no change
    is accepted"""
    best = None
    column = np.concatenate([h_re[:, layer], h_im[:, layer]])
    energy = int(np.sum(column * column))
    for place in range(32):
        old = int(column[place])
        need = goal - energy + old * old
        if need < 0:
            continue
        root = int(np.sqrt(need))
        for value in {root - 1, root, root + 1}:
            if value < 0 or value > stimulus.SAMPLE_MAX:
                continue
            value = value if old >= 0 else -value
            trial_re, trial_im = h_re.copy(), h_im.copy()
            target = trial_re if place < 16 else trial_im
            target[place % 16, layer] = value
            score = accept(trial_re, trial_im)
            if score is not None and (best is None or score < best[0]):
                best = (score, trial_re, trial_im)
    return None if best is None else best[1:]


def weak_layer_segment(rng, task, turn, weak_variance=None):
    """A segment whose weak layer's a_kk meets the turn's target, with the
    strongest layer's T_kk just below 2^(s + 1) for E = 20. The weak column
    is made orthogonal to the others before quantization, so that its pivot
    stays close to a_kk. weak_variance is the weak layer's variance on the
    feedback pass. Returns the segment and the weak layer."""
    nl = task["nl"]
    variance = None if weak_variance is None else np.full(nl, weak_variance, dtype=np.int64)
    low, high, top, first = WEAK_TURNS[turn % len(WEAK_TURNS)]
    for _ in range(20):
        weak = 0 if first else int(rng.integers(0, nl))
        strong = int(rng.choice([k for k in range(nl) if k != weak]))
        n0_w = int(rng.integers(4, max(5, low // 2)))
        n0_mant, n0_exp = stimulus.encode_n0(n0_w << (WEAK_EXPONENT - ldl.W_FRAC), rng)

        # columns in float, the weak one orthogonal to the others
        g = (rng.standard_normal((16, nl)) + 1j * rng.standard_normal((16, nl))) / np.sqrt(2)
        basis, _ = np.linalg.qr(g[:, [k for k in range(nl) if k != weak]])
        g[:, weak] -= basis @ (basis.conj().T @ g[:, weak])
        energy = rng.uniform(0.01, 0.8, size=nl) * 2.0 ** (WEAK_EXPONENT + 1)
        energy[strong] = (0.9999 if top else 0.9) * 2.0 ** (WEAK_EXPONENT + 1)
        energy[weak] = 0.0
        h_re, h_im = stimulus.quantize(g / np.linalg.norm(g, axis=0) * np.sqrt(energy))

        def state(trial_re, trial_im):
            _, _, tt_re, _, n0t, s = arrays.gram(trial_re, trial_im, n0_mant, n0_exp)
            prior = ldl.ldl_task(nl, tt_re, np.zeros_like(tt_re), n0t, variance)["prior"][weak]
            a_kk, e_top = diagonal_in_w(tt_re, n0t, prior, weak)
            return int(s), a_kk, e_top

        # the weak column once its prior term is known
        prior = state(h_re, h_im)[1]
        energy[weak] = ((low + high) / 2 - prior) * 2.0 ** (WEAK_EXPONENT - ldl.W_FRAC)
        column = g[:, weak] / np.linalg.norm(g[:, weak]) * np.sqrt(energy[weak])
        h_re[:, weak], h_im[:, weak] = stimulus.quantize(column)

        def strong_ok(trial_re, trial_im):
            s, _, e_top = state(trial_re, trial_im)
            return 0 if s == WEAK_EXPONENT and e_top == ldl.W_FRAC + 1 else None

        def weak_ok(trial_re, trial_im):
            s, a_kk, e_top = state(trial_re, trial_im)
            if s != WEAK_EXPONENT or (e_top == ldl.W_FRAC + 1) != top or not low <= a_kk <= high:
                return None
            return abs(2 * a_kk - low - high)

        tuned = (h_re, h_im)
        if top and strong_ok(*tuned) is None:
            tuned = tune_column(*tuned, strong, strong_ok, 2 ** (WEAK_EXPONENT + 1) - 64 * n0_w)
        if tuned is not None and weak_ok(*tuned) is None:
            tuned = tune_column(*tuned, weak, weak_ok, int(energy[weak]))
        if tuned is not None:
            break
    else:
        raise SystemExit("weak layer task: no channel meets a_kk of %d to %d" % (low, high))

    h_re, h_im = tuned
    index, symbols, y = stimulus.transmit(rng, h_re + 1j * h_im, qm_list(task), task["nre"],
                                          n0_mant * 2.0 ** n0_exp)
    y_re, y_im = stimulus.quantize(y)
    return {"h_re": h_re, "h_im": h_im, "n0_mant": n0_mant, "n0_exp": n0_exp,
            "y_re": y_re, "y_im": y_im, "index": index, "symbols": symbols}, weak


class WeakTally:
    """Layer exponents of the weak layers of a weak_layer set, before and
    after their limit of 6, printed and checked against WEAK_MIN_COUNTS"""

    def __init__(self, unit):
        self.unit = unit
        self.rows = {}
        self.counts = dict.fromkeys(WEAK_MIN_COUNTS, 0)
        self.passes = set()

    def add(self, task, tt_re, n0t, result, weak):
        a_kk, e_top = diagonal_in_w(tt_re, n0t, result["prior"][weak], weak)
        raw = (e_top - ldl.msb(max(a_kk, 1))) >> 1 if a_kk > 0 else 0
        u_k = result["u"][weak]
        key = (raw, u_k, result["flag"])
        self.rows[key] = self.rows.get(key, 0) + 1
        if u_k == ldl.LAYER_EXP_MAX and not result["flag"]:
            self.counts["u = 6"] += 1
            self.passes.add(task["pass"])
            for value in (256, 511):
                if a_kk == value:
                    self.counts["u = 6 at a_kk = %d" % value] += 1
        if u_k == 5 and a_kk == 512 and not result["flag"]:
            self.counts["u = 5 at a_kk = 512"] += 1
        if raw > ldl.LAYER_EXP_MAX:
            self.counts["limit acting"] += 1
            if u_k != ldl.LAYER_EXP_MAX or not result["flag"]:
                raise SystemExit("%s weak_layer: exponent %d before the limit gives u %d, flag %d" % (
                    self.unit, raw, u_k, result["flag"]))

    def check(self):
        print("%s weak_layer: weak layers by exponent before the limit, u_k and flag" % self.unit)
        for (raw, u_k, flag), count in sorted(self.rows.items()):
            print("  %3d %3d %d  %3d" % (raw, u_k, flag, count))
        missing = ["%s (%d of %d)" % (name, self.counts[name], least)
                   for name, least in WEAK_MIN_COUNTS.items() if self.counts[name] < least]
        if self.passes != {0, 1}:
            missing.append("u = 6 on both passes")
        if missing:
            raise SystemExit("%s weak_layer set lacks %s" % (self.unit, ", ".join(missing)))
        print("%s weak_layer: %d unflagged tasks with u = 6" % (self.unit, self.counts["u = 6"]))


def pivot_edge_gram(rng, task, index):
    """T~ and N0~ with the pivot of one layer one LSB below, at or one LSB
    above the flag threshold. The layer has no off-diagonal terms, so its
    pivot is its own entry of A exactly. A first-pass task has N0~ = 8 p,
    which gives the prior term p, and a feedback task has N0~ = 0."""
    nl = task["nl"]
    layer = int(rng.integers(0, nl))
    target = ldl.PIVOT_THRESHOLD + (index % 3) - 1
    prior = 0 if task["pass"] else int(rng.integers(1, 64))
    tt_re = np.zeros((nl, nl), dtype=np.int64)
    tt_im = np.zeros((nl, nl), dtype=np.int64)
    for i in range(nl):
        tt_re[i, i] = int(rng.integers(1 << 21, 3 << 21))
        for j in range(i + 1, nl):
            tt_re[i, j] = int(rng.integers(-(1 << 17), 1 << 17))
            tt_im[i, j] = int(rng.integers(-(1 << 17), 1 << 17))
    tt_re[layer, :] = 0
    tt_im[layer, :] = 0
    tt_re[:, layer] = 0
    tt_im[:, layer] = 0
    tt_re[layer, layer] = (target - prior) << ldl.IN_SHIFT
    return tt_re, tt_im, prior << ldl.IN_SHIFT, int(rng.integers(0, 47)), layer, target


def pivot_low_gram(rng, task, index):
    """T~ of two identical channel columns with N0~ = 0, found by a scan of
    their common entry so that the second pivot of the pair is -1, 0 or 1.
    At NL = 3 the third layer has no off-diagonal terms."""
    nl = task["nl"]
    target = index % 3 - 1
    pair = sorted(int(k) for k in rng.choice(nl, size=2, replace=False))
    tt_re = np.zeros((nl, nl), dtype=np.int64)
    tt_im = np.zeros((nl, nl), dtype=np.int64)
    for k in range(nl):
        tt_re[k, k] = int(rng.integers(1 << 21, 3 << 21))
    # Near 2^20 the second pivot steps by two and can miss the target, so
    # the scan starts below 700,000.
    start = int(rng.integers(1 << 19, 700000))
    for common in range(start, start + 65536):
        r_0, e_0 = ldl.recip(common)
        l_10 = ldl.rnd(common * r_0, e_0 - 1)
        if ldl.rnd((common << ldl.W_FRAC) - common * l_10, ldl.W_FRAC) == target:
            for i in pair:
                for j in pair:
                    if i <= j:
                        tt_re[i, j] = common << ldl.IN_SHIFT
            return tt_re, tt_im, pair[1], target
    raise SystemExit("pivot low task %d: no pivot of %d from %d up" % (index, target, start))


# Two identical columns near 40 dB whose second pivot stays above the
# threshold, because the reciprocal's error raises it (exact pivot 210)
EDGE_40DB_GRAM = 8388032
EDGE_40DB_N0 = 838
EDGE_40DB_PIVOT = 273


def edge_40db_gram(rng, task):
    """Layers 0 and 1 are the pair, and any further layer has no
    off-diagonal terms."""
    nl = task["nl"]
    tt_re = np.zeros((nl, nl), dtype=np.int64)
    for k in range(2, nl):
        tt_re[k, k] = int(rng.integers(1 << 21, 3 << 21))
    tt_re[0, 0] = tt_re[0, 1] = tt_re[1, 1] = EDGE_40DB_GRAM
    return tt_re, np.zeros((nl, nl), dtype=np.int64), EDGE_40DB_N0, 22


# Parameter sets of the LDL unit and array B as the top builds them
PARAMETER_SETS = 4


def gen_ldl(args, rng):
    if args.case in IRC_CASES:
        gen_ldl_irc(args, rng)
        return
    if args.case in PREC_CASES:
        gen_ldl_prec(args, rng)
        return
    source = TaskSource(rng, feedback_share=1.0 if args.case == "floor_variance" else 0.5)
    files = {name: VectorFile(args.out, name) for name in ("ldl_in.txt", "ldl_out.txt")}
    tally = SpreadTally("ldl")
    weak_tally = WeakTally("ldl")
    turn = 0
    count = len(Q_HOLD_KINDS) if args.case == "q_hold" else args.count
    for index in range(count):
        task = case_task(args.case, source, index)
        nl = task["nl"]
        kind = None
        if args.case == "weak_layer":
            variance = random_variances(rng, nl, args.case) if task["pass"] == 1 else None
            weak_variance = None if variance is None else int(rng.integers(1 << 14, 1 << 16))
            segment, weak = weak_layer_segment(rng, task, index, weak_variance)
            if variance is not None:
                variance[weak] = weak_variance
            _, _, tt_re, tt_im, n0t, s = arrays.gram(segment["h_re"], segment["h_im"],
                                                     segment["n0_mant"], segment["n0_exp"])
            result = ldl.ldl_task(nl, tt_re, tt_im, n0t, variance)
            weak_tally.add(task, tt_re, n0t, result, weak)
        elif args.case == "pivot_low":
            variance = random_variances(rng, nl, args.case) if task["pass"] == 1 else None
            tt_re, tt_im, layer, target = pivot_low_gram(rng, task, index)
            n0t, s = 0, int(rng.integers(0, 47))
            result = ldl.ldl_task(nl, tt_re, tt_im, n0t, variance)
            if result["d"][layer] != target or not result["flag"]:
                raise SystemExit("pivot low task %d: pivot %d, flag %d, intended %d" % (
                    index, result["d"][layer], result["flag"], target))
        elif args.case == "identical_columns" and index == 0:
            variance = None
            tt_re, tt_im, n0t, s = edge_40db_gram(rng, task)
            result = ldl.ldl_task(nl, tt_re, tt_im, n0t)
            if result["d"][1] != EDGE_40DB_PIVOT or result["flag"]:
                raise SystemExit("40 dB edge task: pivot %d, flag %d" % (result["d"][1], result["flag"]))
        elif args.case == "pivot_edge":
            variance = random_variances(rng, nl, args.case) if task["pass"] == 1 else None
            tt_re, tt_im, n0t, s, layer, target = pivot_edge_gram(rng, task, index)
            result = ldl.ldl_task(nl, tt_re, tt_im, n0t, variance)
            # the vectors are only useful if the model sees the intended pivot
            if result["d"][layer] != target or result["flag"] != int(target < ldl.PIVOT_THRESHOLD):
                raise SystemExit("pivot edge task %d: pivot %d, flag %d, intended %d" % (
                    index, result["d"][layer], result["flag"], target))
        else:
            segment = random_segment(rng, task, **case_segment(args.case, rng))
            _, _, tt_re, tt_im, n0t, s = arrays.gram(segment["h_re"], segment["h_im"],
                                                     segment["n0_mant"], segment["n0_exp"])
            variance = random_variances(rng, nl, args.case) if task["pass"] == 1 else None
            if args.case == "spread20" and variance is not None:
                layers, floor, kind = saturated_layers(rng, tt_re, turn)
                variance[layers] = floor
                turn += 1
            result = ldl.ldl_task(nl, tt_re, tt_im, n0t, variance)
            tally.add(task, result, kind)
        var_word = 0 if variance is None else pack_vector_u16(variance)

        files["ldl_in.txt"].transaction(
            fields((pack_token(task), TOKEN_BITS), (int(s), 6), (int(n0t), 24), (var_word, 128)),
            *[fields((int(tt_re[i, j]) & 0xFFFFFF | (int(tt_im[i, j]) & 0xFFFFFF) << 24, 48))
              for i in range(nl) for j in range(i, nl)])
        stok = pack_solve_token(task, solve_fields(result, index % PARAMETER_SETS, int(s)))
        files["ldl_out.txt"].transaction(
            hexfield(stok, SOLVE_BITS),
            *[hexfield(word, 36) for word in pack_pset(result["pset"], nl)])
    if args.case == "spread20":
        tally.check()
    if args.case == "weak_layer":
        weak_tally.check()
    for handle in files.values():
        handle.write()


def pack_vector_u16(values):
    word = 0
    for k, value in enumerate(values):
        word |= (int(value) & 0xFFFF) << (16 * k)
    return word


def random_priors(rng, index, qm_list_of_task, sigma):
    """Consistent Gaussian priors per bit in natural log units."""
    llrs = []
    for k, qm in enumerate(qm_list_of_task):
        bits = stimulus.symbol_bits(index[:, k], qm)
        mean = sigma ** 2 / 2
        llrs.append(mean * (1 - 2 * bits) + sigma * rng.standard_normal(bits.shape))
    return llrs


def gen_sub(args, rng):
    if args.case in IRC_CASES:
        gen_sub_irc(args, rng)
        return
    source = TaskSource(rng, feedback_share=0.5)
    files = {name: VectorFile(args.out, name) for name in ("sub_in.txt", "sub_out.txt")}
    tally = SpreadTally("sub")
    weak_tally = WeakTally("sub")
    turn = 0
    for index in range(args.count):
        task = case_task(args.case, source, index)
        nl = task["nl"]
        weak = None
        if args.case == "weak_layer":
            segment, weak = weak_layer_segment(rng, task, index)
        else:
            segment = random_segment(rng, task, **case_segment(args.case, rng))
        _, _, tt_re, tt_im, n0t, s = arrays.gram(segment["h_re"], segment["h_im"],
                                                 segment["n0_mant"], segment["n0_exp"])
        b_re, b_im, _ = arrays.matched_filter(segment["h_re"], segment["h_im"],
                                              segment["y_re"], segment["y_im"], s)
        mu_re = mu_im = variance = None
        kind = None
        if task["pass"] == 1:
            sigma = rng.uniform(0.5, 6)
            priors = random_priors(rng, segment["index"], qm_list(task), sigma)
            floor = 256
            if args.case == "spread20":
                # saturated priors as the prior format holds them, 127 quarter units
                layers, floor, kind = saturated_layers(rng, tt_re, turn)
                turn += 1
                for k in layers:
                    bits = stimulus.symbol_bits(segment["index"][:, k], qm_list(task)[k])
                    priors[k] = 31.75 * (1 - 2 * bits)
            if weak is not None:
                # no prior on the weak layer, whose variance is then 1 and
                # its prior term the first pass's
                priors[weak] = np.zeros_like(priors[weak])
            mu_re = np.zeros_like(b_re)
            mu_im = np.zeros_like(b_im)
            variance = np.zeros(nl, dtype=np.int64)
            for k, qm in enumerate(qm_list(task)):
                mean, var = double_model.soft_symbols(priors[k], qm)
                mu_re[:, k] = np.clip(np.round(np.real(mean) * 2 ** 13), -2 ** 15, 2 ** 15 - 1)
                mu_im[:, k] = np.clip(np.round(np.imag(mean) * 2 ** 13), -2 ** 15, 2 ** 15 - 1)
                variance[k] = max(int(round(np.mean(var) * 2 ** 14)), floor)
        result = ldl.ldl_task(nl, tt_re, tt_im, n0t, variance)
        tally.add(task, result, kind)
        if weak is not None:
            weak_tally.add(task, tt_re, n0t, result, weak)
        pset = {name: np.array(value, dtype=np.int64) for name, value in result["pset"].items()}
        if args.case == "random" and rng.random() < 0.1:
            # arbitrary sets drive the saturations of array B
            pset = {name: rng.integers(-(1 << 17), 1 << 17, size=value.shape) for name, value in pset.items()}
            pset["dm"] = rng.integers(0, 1 << 18, size=nl)
            pset["gm"] = rng.integers(0, 1 << 18, size=nl)
            pset["sh"] = rng.integers(0, 64, size=nl)
            pset["u"] = rng.integers(ldl.LAYER_EXP_MIN, ldl.LAYER_EXP_MAX + 1, size=nl)
            pset["l_re"] = np.tril(pset["l_re"], -1)
            pset["l_im"] = np.tril(pset["l_im"], -1)
            pset["tp_re"] = np.triu(pset["tp_re"])
            pset["tp_im"] = np.triu(pset["tp_im"])
        x_re, x_im = arrays.array_b(pset, b_re, b_im, mu_re, mu_im)

        solve = solve_fields(result, index % PARAMETER_SETS, int(s))
        stok = hexfield(pack_solve_token(task, solve), SOLVE_BITS)
        zero = np.zeros(nl, dtype=np.int64)
        lines = [stok] + [hexfield(word, 36) for word in pack_pset(pset, nl)]
        for r in range(task["nre"]):
            mu = (zero, zero) if mu_re is None else (mu_re[r], mu_im[r])
            lines.append(fields((pack_vector(b_re[r], b_im[r]), 256), (pack_vector(*mu), 256)))
        files["sub_in.txt"].transaction(*lines)
        files["sub_out.txt"].transaction(stok, *[hexfield(pack_vector(x_re[r], x_im[r]), 256)
                                                 for r in range(task["nre"])])
    if args.case == "spread20":
        tally.check()
    if args.case == "weak_layer":
        weak_tally.check()
    for handle in files.values():
        handle.write()


# -----------------------------------------------------------------------------
# Interference rejection combining
# -----------------------------------------------------------------------------

IRC_CASES = ("irc", "irc_pivot_edge", "irc_cov_err", "irc_mix", "irc_whiten_limits", "irc_strong")
IRC_UNITS = {"irc": ("ldl", "sub", "mfg"), "irc_pivot_edge": ("ldl",), "irc_cov_err": ("ldl",), "irc_mix": ("ldl",),
             "irc_whiten_limits": ("sub",), "irc_strong": ("sub",)}


def irc_segment(rng, task):
    """Channel, covariance record and samples of one IRC segment. About
    one segment in ten each has a failed COV beat, an R of rank below 16
    with N0 = 0, or R = N0 I."""
    nl = task["nl"]
    h = stimulus.rayleigh(rng, (), nl, rng.uniform(0, 20))
    h_re, h_im = stimulus.quantize(h)
    h_q = h_re + 1j * h_im
    n0 = float(stimulus.noise_variance(rng.uniform(0, 40)))
    n0_mant, n0_exp = stimulus.encode_n0(n0, rng)
    pick = rng.random()
    kind = "rank" if pick < 0.1 else "white" if pick < 0.2 else "cov_err" if pick < 0.3 else "normal"
    if kind == "rank":
        count = int(rng.integers(1, 16))
        g = stimulus.interferers(rng, (), count, rng.uniform(0, 20), n0)
        noise_level = 0.0
    elif kind == "white":
        g = np.zeros((16, 0), dtype=complex)
        noise_level = n0
    else:
        g = stimulus.interferers(rng, (), int(rng.integers(0, 5)), rng.uniform(0, 20), n0)
        noise_level = n0
    r_re, r_im, r_exp = stimulus.encode_covariance(stimulus.covariance(g, noise_level))
    index, symbols, y = stimulus.transmit(rng, h_q, qm_list(task), task["nre"], noise_level)
    interference = (rng.standard_normal((task["nre"], g.shape[1])) +
                    1j * rng.standard_normal((task["nre"], g.shape[1]))) / np.sqrt(2)
    y_re, y_im = stimulus.quantize(y + interference @ g.T)
    return {"h_re": h_re, "h_im": h_im, "n0_mant": n0_mant, "n0_exp": n0_exp, "y_re": y_re, "y_im": y_im,
            "index": index, "symbols": symbols, "r_re": r_re, "r_im": r_im, "r_exp": int(r_exp),
            "cov_err": kind == "cov_err"}


def irc_pivot_edge_segment(rng, task, index):
    """A covariance record whose pivot of stream q is one LSB below, at or
    one LSB above theta_R in W. Streams p and q are coupled only to each
    other, the others hold a random covariance with sR = 14, and a scan
    of the coupling c finds a diagonal entry of q that gives the pivot."""
    target = irc.COV_THRESHOLD + index % 3 - 1
    p, q = sorted(int(k) for k in rng.choice(16, size=2, replace=False))
    g = stimulus.interferers(rng, (), 2, 10.0, 1.0)
    base = stimulus.covariance(g, 1.0)
    base *= 2 ** 14.6 / np.max(np.real(np.diagonal(base)))
    base[[p, q], :] = 0
    base[:, [p, q]] = 0
    r_re, r_im, _ = stimulus.encode_covariance(base)
    a_pp = int(rng.integers(1 << 14, 1 << 15))
    r_re[p, p] = a_pp
    candidates = 512
    scale = rng.uniform(0.1, 0.9, size=candidates) * a_pp
    phase = rng.uniform(0, 2 * np.pi, size=candidates)
    c_re = np.round(scale * np.cos(phase)).astype(np.int64)
    c_im = np.round(scale * np.sin(phase)).astype(np.int64)
    shift = ldl.W_FRAC - 14
    x = np.round((c_re ** 2 + c_im ** 2) / a_pp + target / 2 ** shift).astype(np.int64)
    for _ in range(2):
        batch_re = np.repeat(r_re[None], candidates, axis=0)
        batch_im = np.repeat(r_im[None], candidates, axis=0)
        batch_re[:, p, q] = c_re
        batch_im[:, p, q] = c_im
        batch_re[:, q, q] = x
        pivot = irc.covariance(batch_re, batch_im, np.zeros(candidates, dtype=np.int64))["d"][:, q]
        hit = pivot == target
        if np.any(hit):
            chosen = int(np.argmax(hit))
            r_re, r_im = batch_re[chosen], batch_im[chosen]
            break
        x = x + np.where((target - pivot) % (1 << shift) == 0, (target - pivot) >> shift, 0)
    else:
        raise SystemExit("IRC pivot edge task %d: no pivot of %d" % (index, target))
    segment = irc_segment(rng, task)
    segment.update({"r_re": r_re, "r_im": r_im, "r_exp": int(rng.integers(0, 32)), "cov_err": False})
    return segment, q, target


def irc_channel_bytes(segment, nl):
    """The 1,152-byte channel record of an IRC segment."""
    front = b"".join(beat.to_bytes(64, "little") for beat in channel_beats(segment, nl))
    return front.ljust(COV_OFFSET, b"\0") + pack_cov_record(segment["r_re"], segment["r_im"], segment["r_exp"])


def cov_beat_lines(rng, chan, failed):
    beats = [int.from_bytes(chan[COV_OFFSET + 64 * k:COV_OFFSET + 64 * k + 64], "little") for k in range(9)]
    errors = [0] * 9
    if failed:
        where = int(rng.integers(0, 9))
        errors[where] = 1
        beats[where] = 0
    return [fields((err, 1), (beat, 512)) for err, beat in zip(errors, beats)]


def gen_ldl_irc(args, rng):
    if args.case in IRC_TOKEN_SETS:
        IRC_TOKEN_SETS[args.case](args, rng)
        return
    pivot_edge = args.case == "irc_pivot_edge"
    source = TaskSource(rng, feedback_share=0.0 if pivot_edge else 0.5)
    names = ("cov_in.txt", "cov_out.txt", "ldl_in.txt", "ldl_out.txt")
    files = {name: VectorFile(args.out, name) for name in names}
    for index in range(args.count):
        task = source.next(feedback=False) if pivot_edge else source.next()
        nl = task["nl"]
        if pivot_edge:
            segment, stream, target = irc_pivot_edge_segment(rng, task, index)
        else:
            segment = irc_segment(rng, task)
        chan = irc_channel_bytes(segment, nl)
        front = thm_model.irc_front_task(nl, chan, [], segment["cov_err"])
        if pivot_edge:
            wset = front["wset"]
            if wset["d"][stream] != target or bool(wset["flag"]) != (target < irc.COV_THRESHOLD):
                raise SystemExit("IRC pivot edge task %d: pivot %d, flag %d, intended %d" % (
                    index, wset["d"][stream], wset["flag"], target))

        if task["pass"] == 0:
            files["cov_in.txt"].transaction(hexfield(pack_token(task), TOKEN_BITS),
                                            *cov_beat_lines(rng, chan, segment["cov_err"]))
            files["cov_out.txt"].transaction(
                fields((pack_token(task), TOKEN_BITS), (front["cflag"], 1)),
                *[hexfield(word, 36) for word in pack_wset(front["wset"])])
        else:
            front = thm_model.irc_record_task(nl, front["record"])

        variance = random_variances(rng, nl, args.case) if task["pass"] == 1 else None
        result = irc.factor_task(nl, front["tt_re"], front["tt_im"], front["n0t"], variance, front["cflag"])
        var_word = 0 if variance is None else pack_vector_u16(variance)
        files["ldl_in.txt"].transaction(
            fields((pack_token(task), TOKEN_BITS), (front["bexp"], 6), (front["n0t"], 24), (var_word, 128),
                   (front["cflag"], 1)),
            *[fields((int(front["tt_re"][i, j]) & 0xFFFFFF | (int(front["tt_im"][i, j]) & 0xFFFFFF) << 24, 48))
              for i in range(nl) for j in range(i, nl)])
        stok = pack_solve_token(task, solve_fields(result, index % PARAMETER_SETS, front["bexp"]))
        files["ldl_out.txt"].transaction(
            fields((stok, SOLVE_BITS), (front["cflag"], 1)),
            *[hexfield(word, 36) for word in pack_pset(result["pset"], nl)])
    for handle in files.values():
        handle.write()


# -----------------------------------------------------------------------------
# LDL sets with IRC tokens
# -----------------------------------------------------------------------------

# Pivot kinds of ldl_cover.txt: no edge record, then a pivot of R one LSB
# below, at and above theta_R
EDGE_NONE = 0


class IrcTokenSet:
    """The four files of an IRC set and ldl_cover.txt, for tasks whose
    tokens carry the IRC bit where the task is an IRC task. A record whose
    beats in failed are reported as failed is zeroed there, R = 0 for the
    model, and its task's Solve token has ERR set."""

    def __init__(self, directory):
        names = ("cov_in.txt", "cov_out.txt", "ldl_in.txt", "ldl_out.txt", "ldl_cover.txt")
        self.files = {name: VectorFile(directory, name) for name in names}
        self.index = 0

    def irc_task(self, rng, task, segment, failed=(), edge=EDGE_NONE):
        nl = task["nl"]
        task["irc"] = 1
        chan = irc_channel_bytes(segment, nl)
        front = thm_model.irc_front_task(nl, chan, [], bool(failed) or segment["cov_err"])
        if task["pass"] == 0:
            beats = [int.from_bytes(chan[COV_OFFSET + 64 * k:COV_OFFSET + 64 * k + 64], "little")
                     for k in range(9)]
            self.files["cov_in.txt"].transaction(
                hexfield(pack_token(task), TOKEN_BITS),
                *[fields((int(k in failed), 1), (0 if k in failed else beats[k], 512)) for k in range(9)])
            self.files["cov_out.txt"].transaction(
                fields((pack_token(task), TOKEN_BITS), (front["cflag"], 1)),
                *[hexfield(word, 36) for word in pack_wset(front["wset"])])
        else:
            front = thm_model.irc_record_task(nl, front["record"])
        variance = random_variances(rng, nl, "random") if task["pass"] == 1 else None
        result = irc.factor_task(nl, front["tt_re"], front["tt_im"], front["n0t"], variance, front["cflag"])
        solved = dict(task)
        solved["err"] = int(task["err"] or (task["pass"] == 0 and bool(failed)))
        self.write(task, solved, front["bexp"], front["n0t"], front["tt_re"], front["tt_im"], variance,
                   front["cflag"], result, edge)
        return front

    def plain_task(self, rng, task):
        nl = task["nl"]
        segment = random_segment(rng, task)
        _, _, tt_re, tt_im, n0t, s = arrays.gram(segment["h_re"], segment["h_im"], segment["n0_mant"],
                                                 segment["n0_exp"])
        variance = random_variances(rng, nl, "random") if task["pass"] == 1 else None
        result = ldl.ldl_task(nl, tt_re, tt_im, n0t, variance)
        self.write(task, task, int(s), int(n0t), tt_re, tt_im, variance, 0, result, EDGE_NONE)

    def write(self, task, solved, bexp, n0t, tt_re, tt_im, variance, cflag, result, edge):
        nl = task["nl"]
        var_word = 0 if variance is None else pack_vector_u16(variance)
        self.files["ldl_in.txt"].transaction(
            fields((pack_token(task), TOKEN_BITS), (bexp, 6), (n0t, 24), (var_word, 128), (cflag, 1)),
            *[fields((int(tt_re[i, j]) & 0xFFFFFF | (int(tt_im[i, j]) & 0xFFFFFF) << 24, 48))
              for i in range(nl) for j in range(i, nl)])
        stok = pack_solve_token(solved, solve_fields(result, self.index % PARAMETER_SETS, bexp))
        self.files["ldl_out.txt"].transaction(
            fields((stok, SOLVE_BITS), (cflag, 1)),
            *[hexfield(word, 36) for word in pack_pset(result["pset"], nl)])
        self.files["ldl_cover.txt"].transaction(hexfield(edge, 4))
        self.index += 1

    def close(self):
        for handle in self.files.values():
            handle.write()


def failed_beats(rng):
    """The first, a middle or the last beat, and now and then a second
    failed beat."""
    where = int(rng.choice([0, int(rng.integers(1, 8)), 8]))
    if rng.random() < 0.2:
        return tuple(sorted({where, int(rng.integers(0, 9))}))
    return (where,)


# The set opens with a fixed run, so that every point is hit whatever the
# seed: records failing on their first, a middle and their last beat, a
# good record between them, an IRC feedback task and a task without IRC
# between IRC first-pass tasks, which take no ERR bit, and ERR arriving
# with the Gram token.
COV_ERR_OPENING = (("first", (0,), 0), ("first", (), 0), ("first", (4,), 0), ("feedback", (), 0),
                   ("first", (8,), 0), ("plain", (), 0), ("first", (), 1), ("first", (2, 6), 1))


def gen_ldl_cov_err(args, rng):
    """IRC first-pass tasks of which about half have a failed COV beat,
    among IRC feedback tasks and tasks without IRC."""
    source = TaskSource(rng, feedback_share=0.0)
    vectors = IrcTokenSet(args.out)
    for index in range(args.count):
        if index < len(COV_ERR_OPENING):
            kind, failed, err_in = COV_ERR_OPENING[index]
        else:
            pick = rng.random()
            kind = "plain" if pick < 0.15 else "feedback" if pick < 0.35 else "first"
            failed = failed_beats(rng) if kind == "first" and rng.random() < 0.5 else ()
            err_in = int(rng.random() < 0.125)
        task = source.next(feedback=(kind == "feedback"))
        task["err"] = err_in
        if kind == "plain":
            vectors.plain_task(rng, task)
            continue
        segment = irc_segment(rng, task)
        segment["cov_err"] = False
        front = vectors.irc_task(rng, task, segment, failed)
        if failed and not front["cflag"]:
            raise SystemExit("COV error task %d: record with failed beats %s not flagged" % (index, failed))
    vectors.close()


def gen_ldl_irc_mix(args, rng):
    """Tasks without IRC, random IRC tasks of both passes and first-pass
    records with a pivot of R at 63, 64 and 65 in W, in a random order."""
    edges = max(3, 3 * (3 * args.count // 30))
    plain = (args.count - edges) // 2
    kinds = ["edge"] * edges + ["plain"] * plain + ["irc"] * (args.count - edges - plain)
    kinds = [kinds[k] for k in rng.permutation(args.count)]
    source = TaskSource(rng, feedback_share=0.5)
    vectors = IrcTokenSet(args.out)
    edge_count = 0
    for index, kind in enumerate(kinds):
        task = source.next(feedback=False) if kind == "edge" else source.next()
        if kind == "plain":
            vectors.plain_task(rng, task)
        elif kind == "irc":
            segment = irc_segment(rng, task)
            failed = failed_beats(rng) if segment["cov_err"] else ()
            vectors.irc_task(rng, task, segment, failed)
        else:
            segment, stream, target = irc_pivot_edge_segment(rng, task, edge_count)
            edge_count += 1
            front = vectors.irc_task(rng, task, segment, edge=target - irc.COV_THRESHOLD + 2)
            wset = front["wset"]
            if wset["d"][stream] != target or bool(wset["flag"]) != (target < irc.COV_THRESHOLD):
                raise SystemExit("IRC mix task %d: pivot %d, flag %d, intended %d" % (
                    index, wset["d"][stream], wset["flag"], target))
    vectors.close()


IRC_TOKEN_SETS = {"irc_cov_err": gen_ldl_cov_err, "irc_mix": gen_ldl_irc_mix}


def random_wset(rng):
    """An arbitrary whitening set, which drives Whiten's saturations."""
    if rng.random() < 0.1:
        return {"lr_re": np.zeros((16, 16), dtype=np.int64), "lr_im": np.zeros((16, 16), dtype=np.int64),
                "dm": np.zeros(16, dtype=np.int64), "kx": np.int64(0), "xsh": np.int64(0), "flag": np.bool_(True)}
    lower = np.tril(np.ones((16, 16), dtype=bool), -1)
    return {"lr_re": np.where(lower, rng.integers(-(1 << 17), 1 << 17, size=(16, 16)), 0),
            "lr_im": np.where(lower, rng.integers(-(1 << 17), 1 << 17, size=(16, 16)), 0),
            "dm": rng.integers(0, 1 << 18, size=16), "kx": np.int64(rng.integers(0, 46)),
            "xsh": np.int64(rng.integers(0, 16)), "flag": np.bool_(False)}


def replace_wset(front, segment, wset):
    """Whiten and G y~ of a first-pass task again, with another whitening set"""
    white = irc.whiten(wset, front["h_re"], front["h_im"])
    b_re, b_im, _ = arrays.matched_filter(white["x_re"], white["x_im"], segment["y_re"], segment["y_im"],
                                          white["s"])
    front.update({"bexp": int(white["s"]), "n0t": int(white["n0t"]), "tt_re": white["tt_re"],
                  "tt_im": white["tt_im"], "cflag": int(white["flag"]), "b_re": b_re, "b_im": b_im,
                  "wset": wset, "white": white})


def write_whiten_task(files, task, index, front):
    """Whiten's vectors and the first-pass Solve that follows it"""
    nl = task["nl"]
    wset = front["wset"]
    white = front["white"]
    files["whiten_in.txt"].transaction(
        hexfield(pack_token(task), TOKEN_BITS),
        *[hexfield(word, 36) for word in pack_wset(wset)],
        *[hexfield(word, 512) for word in pack_columns(front["h_re"], front["h_im"])])
    files["whiten_out.txt"].transaction(
        fields((pack_token(task), TOKEN_BITS), (int(white["kx"]), 6), (int(white["s"]), 6),
               (int(white["n0t"]), 24), (int(white["flag"]), 1), (int(white["xsat"]), 16)),
        *[hexfield(word, 512) for word in pack_columns(white["x_re"], white["x_im"])],
        *[fields((int(white["tt_re"][i, j]) & 0xFFFFFF | (int(white["tt_im"][i, j]) & 0xFFFFFF) << 24, 48))
          for i in range(nl) for j in range(i, nl)])

    solve, result, x_re, x_im = thm_model.solve_task(task, front, None, None, None, front["b_re"],
                                                     front["b_im"], index % PARAMETER_SETS)
    stok = hexfield(pack_solve_token(task, solve), SOLVE_BITS)
    zero = np.zeros(nl, dtype=np.int64)
    pset = {name: np.array(value, dtype=np.int64) for name, value in result["pset"].items()}
    files["sub_in.txt"].transaction(
        stok, *[hexfield(word, 36) for word in pack_pset(pset, nl)],
        *[fields((pack_vector(front["b_re"][r], front["b_im"][r]), 256), (pack_vector(zero, zero), 256))
          for r in range(task["nre"])])
    files["sub_out.txt"].transaction(stok, *[hexfield(pack_vector(x_re[r], x_im[r]), 256)
                                             for r in range(task["nre"])])


WHITEN_FILES = ("whiten_in.txt", "whiten_out.txt", "sub_in.txt", "sub_out.txt")


def gen_sub_irc(args, rng):
    if args.case == "irc_whiten_limits":
        gen_sub_whiten_limits(args, rng)
        return
    if args.case == "irc_strong":
        gen_sub_irc_strong(args, rng)
        return
    source = TaskSource(rng, feedback_share=0.0)
    files = {name: VectorFile(args.out, name) for name in WHITEN_FILES}
    for index in range(args.count):
        task = source.next(feedback=False)
        nl = task["nl"]
        segment = irc_segment(rng, task)
        chan = irc_channel_bytes(segment, nl)
        samples = [beat.to_bytes(64, "little") for beat in sample_beats(segment)]
        front = thm_model.irc_front_task(nl, chan, samples, segment["cov_err"])
        if rng.random() < 0.1:
            replace_wset(front, segment, random_wset(rng))
        write_whiten_task(files, task, index, front)
    for handle in files.values():
        handle.write()


# Column peaks of the irc_whiten_limits set: -2^m, -2^m + 1 and 2^m - 1 for
# every m that s15.0 holds, and a column of zeros
WHITEN_PEAKS = tuple(sorted({-(1 << m) for m in range(16)} | {1 - (1 << m) for m in range(1, 16)} |
                            {(1 << m) - 1 for m in range(1, 16)} | {0}))
# Output shifts xsh + hs of the first column, in turn: the last that can
# leave a nonzero X~, the limit, one past it, the largest that the LDL unit
# writes and the largest that the fields hold. None takes the task's own
# covariance set.
WHITEN_SHIFTS = (17, 18, None, 19, 25, None, 26)
XSH_MAX = 15


def column_exponent(peak):
    """hs of the arithmetic chapter, section 10.5, step 1"""
    return int(irc.column_exponent(abs(peak)))


def peak_column(rng, peak):
    """A column of H whose largest component magnitude is that of peak,
    with peak itself at a random stream and part"""
    bound = max(abs(peak), 1) - 1 if peak < 0 else abs(peak)
    values = rng.integers(-bound, bound + 1, size=32)
    values[int(rng.integers(0, 32))] = peak
    return values[:16], values[16:]


def growing_wset(rng):
    """A whitening set whose substitutions saturate w and z, so that the
    output shift decides X~"""
    lower = np.tril(np.ones((16, 16), dtype=bool), -1)
    scale = int(rng.integers(3, 7))
    return {"lr_re": np.where(lower, rng.integers(-(1 << 17), 1 << 17, size=(16, 16)) >> scale, 0),
            "lr_im": np.where(lower, rng.integers(-(1 << 17), 1 << 17, size=(16, 16)) >> scale, 0),
            "dm": rng.integers(1 << 17, 1 << 18, size=16), "kx": np.int64(rng.integers(0, 46)),
            "xsh": np.int64(0), "flag": np.bool_(False)}


class WhitenTally:
    """Column peaks and output shifts of an irc_whiten_limits set. A shift
    counts where z reaches 2^16 in magnitude, which shows in X~ at shift 17."""

    def __init__(self):
        self.peaks = dict.fromkeys(WHITEN_PEAKS, 0)
        self.shifts = {}

    def add(self, wset, h_re, h_im, white, peaks, index):
        if wset["flag"]:
            return
        for k, peak in enumerate(peaks):
            column = np.concatenate([h_re[:, k], h_im[:, k]])
            if np.max(np.abs(column)) != abs(peak) or peak not in column:
                raise SystemExit("Whiten task %d: column %d does not peak at %d" % (index, k, peak))
            self.peaks[peak] += 1
            shift = int(wset["xsh"]) + column_exponent(peak) + int(white["ex"])
            z_peak = max(np.max(np.abs(white["z_re"][:, k])), np.max(np.abs(white["z_im"][:, k])))
            large = shift >= 17 and z_peak >= 1 << 16
            if shift > 17 and np.any(white["x_re"][:, k] | white["x_im"][:, k]):
                raise SystemExit("Whiten task %d: column %d has X~ at shift %d" % (index, k, shift))
            counts = self.shifts.setdefault(shift, [0, 0])
            counts[0] += 1
            counts[1] += int(bool(large))

    def check(self):
        print("sub irc_whiten_limits: columns by peak")
        print("  " + " ".join("%d:%d" % (peak, count) for peak, count in sorted(self.peaks.items())))
        print("sub irc_whiten_limits: columns by shift xsh + hs, all and with z of 2^16 or more")
        print("  " + " ".join("%d:%d/%d" % (shift, *counts) for shift, counts in sorted(self.shifts.items())))
        missing = ["peak %d" % peak for peak in WHITEN_PEAKS if not self.peaks[peak]]
        missing += ["shift %d" % shift for shift in WHITEN_SHIFTS
                    if shift is not None and self.shifts.get(shift, [0, 0])[1] == 0]
        if missing:
            raise SystemExit("sub irc_whiten_limits set lacks %s" % ", ".join(missing))


def gen_sub_whiten_limits(args, rng):
    """IRC first-pass tasks whose H columns peak at the boundaries of the
    column exponent, and whose first column takes the output shift of its
    turn. Every other task keeps its covariance set, and a task with a
    shift turn takes a set that saturates z."""
    source = TaskSource(rng, feedback_share=0.0)
    files = {name: VectorFile(args.out, name) for name in WHITEN_FILES}
    tally = WhitenTally()
    next_peak = 0
    for index in range(args.count):
        task = source.next(feedback=False)
        nl = task["nl"]
        segment = irc_segment(rng, task)
        shift = WHITEN_SHIFTS[index % len(WHITEN_SHIFTS)]
        peaks = []
        if shift is not None:
            xsh = int(rng.integers(max(1, shift - irc.COLUMN_PEAK), min(XSH_MAX, shift) + 1))
            peaks.append(int(rng.choice([peak for peak in WHITEN_PEAKS if column_exponent(peak) == shift - xsh])))
        while len(peaks) < nl:
            peaks.append(WHITEN_PEAKS[next_peak % len(WHITEN_PEAKS)])
            next_peak += 1
        for k, peak in enumerate(peaks):
            segment["h_re"][:, k], segment["h_im"][:, k] = peak_column(rng, peak)

        chan = irc_channel_bytes(segment, nl)
        samples = [beat.to_bytes(64, "little") for beat in sample_beats(segment)]
        front = thm_model.irc_front_task(nl, chan, samples, segment["cov_err"])
        if shift is not None:
            wset = growing_wset(rng)
            wset["xsh"] = np.int64(xsh)
            replace_wset(front, segment, wset)
        tally.add(front["wset"], front["h_re"], front["h_im"], front["white"], peaks, index)
        write_whiten_task(files, task, index, front)
    tally.check()
    for handle in files.values():
        handle.write()


# Strong columns of the irc_strong set: -2^m, -2^m + 1 and 2^m - 1 for the
# peak bits 12 to 15, where the column exponent turns negative and the
# output exponent ex steps
STRONG_PEAKS = tuple(value for m in range(12, 16) for value in (-(1 << m), 1 - (1 << m), (1 << m) - 1))
# Every fifth task takes a set whose k_x cuts ex, so that the output shift
# turns negative
CUT_SET_TURN = 5


def rayleigh_column(rng, peak):
    """A Rayleigh column scaled below the magnitude of peak, with peak
    itself at a random stream and part"""
    bound = max(abs(peak), 1) - 1 if peak < 0 else abs(peak)
    values = np.concatenate([rng.standard_normal(16), rng.standard_normal(16)])
    values = np.round(values / np.max(np.abs(values)) * bound * rng.uniform(0.5, 1.0)).astype(np.int64)
    values[int(rng.integers(0, 32))] = peak
    return values[:16], values[16:]


def strong_segment(rng, task, peaks):
    """An IRC segment whose columns peak at peaks, with N0 and the
    interferers at the level of a channel of rms 2^13"""
    nl = task["nl"]
    h_re = np.zeros((16, nl), dtype=np.int64)
    h_im = np.zeros((16, nl), dtype=np.int64)
    for k, peak in enumerate(peaks):
        h_re[:, k], h_im[:, k] = rayleigh_column(rng, peak)
    n0 = float(stimulus.noise_variance(rng.uniform(10, 40))) * 16
    n0_mant, n0_exp = stimulus.encode_n0(n0, rng)
    g = stimulus.interferers(rng, (), int(rng.integers(0, 5)), rng.uniform(0, 25), n0)
    r_re, r_im, r_exp = stimulus.encode_covariance(stimulus.covariance(g, n0))
    index, symbols, y = stimulus.transmit(rng, h_re + 1j * h_im, qm_list(task), task["nre"], n0)
    interference = (rng.standard_normal((task["nre"], g.shape[1])) +
                    1j * rng.standard_normal((task["nre"], g.shape[1]))) / np.sqrt(2)
    y_re, y_im = stimulus.quantize(y + interference @ g.T)
    return {"h_re": h_re, "h_im": h_im, "n0_mant": n0_mant, "n0_exp": n0_exp, "y_re": y_re, "y_im": y_im,
            "index": index, "symbols": symbols, "r_re": r_re, "r_im": r_im, "r_exp": int(r_exp),
            "cov_err": False}


def cut_wset(rng, wset):
    """The task's own set with k_x of 0 to 2 and xsh of 0 or 1, so that ex
    is cut and the output shift of a strong column is negative"""
    wset = dict(wset)
    wset["kx"] = np.int64(rng.integers(0, 3))
    wset["xsh"] = np.int64(rng.integers(0, 2))
    return wset


class StrongTally:
    """Column exponents, output exponents and output shifts of an
    irc_strong set"""

    def __init__(self):
        self.peaks = dict.fromkeys(STRONG_PEAKS, 0)
        self.column_exps = {}
        self.output_exps = {}
        self.shifts = {}
        self.mixed = 0
        self.saturated = 0

    def add(self, white, peaks, flag):
        if flag:
            return
        for peak in peaks:
            if peak in self.peaks:
                self.peaks[peak] += 1
        for k, hs in enumerate(white["hs"]):
            self.column_exps[int(hs)] = self.column_exps.get(int(hs), 0) + 1
            shift = int(white["xsh"]) + int(hs) + int(white["ex"])
            live = int(np.any(white["z_re"][:, k] | white["z_im"][:, k]))
            counts = self.shifts.setdefault(shift, [0, 0])
            counts[0] += 1
            counts[1] += live
        self.output_exps[int(white["ex"])] = self.output_exps.get(int(white["ex"]), 0) + 1
        self.mixed += int(any(abs(peak) >= 1 << 12 for peak in peaks) and any(abs(peak) < 1 << 11 for peak in peaks))
        self.saturated += int(white["xsat"] > 0)

    def check(self):
        print("sub irc_strong: strong columns by peak")
        print("  " + " ".join("%d:%d" % item for item in sorted(self.peaks.items())))
        print("sub irc_strong: columns by hs " +
              " ".join("%d:%d" % item for item in sorted(self.column_exps.items())))
        print("sub irc_strong: tasks by ex " + " ".join("%d:%d" % item for item in sorted(self.output_exps.items())))
        print("sub irc_strong: columns by shift xsh + hs + ex, all and with nonzero z")
        print("  " + " ".join("%d:%d/%d" % (shift, *counts) for shift, counts in sorted(self.shifts.items())))
        print("sub irc_strong: %d tasks mix strong and weak columns, %d tasks saturate" % (self.mixed,
                                                                                          self.saturated))
        missing = ["peak %d" % peak for peak, count in self.peaks.items() if not count]
        missing += ["hs %d" % hs for hs in (-4, -3, -2, 0) if not self.column_exps.get(hs)]
        missing += ["ex %d" % ex for ex in range(4) if not self.output_exps.get(ex)]
        missing += ["a negative shift with nonzero z"] if not any(
            counts[1] for shift, counts in self.shifts.items() if shift < 0) else []
        missing += ["a task of strong and weak columns"] if not self.mixed else []
        if missing:
            raise SystemExit("sub irc_strong set lacks %s" % ", ".join(missing))


def gen_sub_irc_strong(args, rng):
    """IRC first-pass tasks whose first column takes the strong peaks in
    turn and whose other columns are strong or weak, with covariance sets
    of the segment's own R"""
    source = TaskSource(rng, feedback_share=0.0)
    files = {name: VectorFile(args.out, name) for name in WHITEN_FILES}
    tally = StrongTally()
    for index in range(args.count):
        task = source.next(feedback=False)
        nl = task["nl"]
        peaks = [STRONG_PEAKS[index % len(STRONG_PEAKS)]]
        while len(peaks) < nl:
            if rng.random() < 0.5:
                peaks.append(int(rng.choice(STRONG_PEAKS)))
            else:
                peaks.append(int(rng.integers(-(1 << 11), 1 << 11)))
        segment = strong_segment(rng, task, peaks)
        chan = irc_channel_bytes(segment, nl)
        samples = [beat.to_bytes(64, "little") for beat in sample_beats(segment)]
        front = thm_model.irc_front_task(nl, chan, samples, segment["cov_err"])
        if index % CUT_SET_TURN == CUT_SET_TURN - 1:
            replace_wset(front, segment, cut_wset(rng, front["wset"]))
        white = dict(front["white"], xsh=front["wset"]["xsh"])
        tally.add(white, peaks, bool(front["wset"]["flag"]))
        write_whiten_task(files, task, index, front)
    tally.check()
    for handle in files.values():
        handle.write()


# -----------------------------------------------------------------------------
# Priors, mapper and demapper
# -----------------------------------------------------------------------------

def prior_bytes(rng, task, index, sigma, saturated=False):
    """Prior bytes (NRE, BPR) from a decoder that emits consistent Gaussian
    LLRs of standard deviation sigma (natural log units)."""
    columns = []
    for k, qm in enumerate(qm_list(task)):
        bits = stimulus.symbol_bits(index[:, k], qm)
        llr = sigma ** 2 / 2 * (1 - 2 * bits) + sigma * rng.standard_normal(bits.shape)
        if saturated:
            llr = 64.0 * (1 - 2 * bits)
        columns.append(np.clip(np.round(4 * llr), -127, 127).astype(np.int64))
    values = np.concatenate(columns, axis=1)
    if not saturated:
        values[rng.random(values.shape) < 0.002] = -128
    return values


def random_floor(rng, case):
    if case == "saturated_priors":
        return 256
    return int(rng.choice([1, 64, 256, 1024, 4096, int(rng.integers(1, 1 << 14))]))


def feedback_chain(rng, task, case):
    """A realistic feedback task: segment, priors, floor and the model
    outputs of every unit."""
    segment = random_segment(rng, task, **case_segment(case, rng))
    sigma = rng.uniform(0.5, 6)
    priors = prior_bytes(rng, task, segment["index"], sigma, saturated=(case == "saturated_priors"))
    floor = random_floor(rng, case)
    return segment, priors, floor


def gen_map(args, rng):
    source = TaskSource(rng, feedback_share=0.8)
    files = {name: VectorFile(args.out, name) for name in ("map_in.txt", "map_out.txt")}
    for index in range(args.count):
        task = case_task(args.case, source, index)
        if task["pass"] == 0:
            floor = random_floor(rng, args.case)
            files["map_in.txt"].transaction(fields((pack_token(task), TOKEN_BITS), (floor, 16), (0, 8)))
            files["map_out.txt"].transaction(fields((pack_token(task), TOKEN_BITS), (0, 128)))
            continue
        segment, priors, floor = feedback_chain(rng, task, args.case)
        priors_var = priors.copy()
        fail = 0
        out = dict(task)
        if args.case == "read_err" and rng.random() < 0.5:
            offset = task["llra"] % 64
            total = priors.size
            beats = (offset + total + 63) // 64
            beat = int(rng.integers(0, beats))
            flat = priors_var.reshape(-1)
            flat[max(0, 64 * beat - offset):max(0, 64 * beat + 64 - offset)] = 0
            fail = beat + 1
            out["err"] = 1
        mu_re, mu_im, variance = thm_model.mapper_task(task, priors, priors_var, floor)
        files["map_in.txt"].transaction(
            fields((pack_token(task), TOKEN_BITS), (floor, 16), (fail, 8)),
            *[hexfield(pack_prior(priors[r]), 8 * task["bpr"]) for r in range(task["nre"])])
        files["map_out.txt"].transaction(
            fields((pack_token(out), TOKEN_BITS), (pack_vector_u16(variance), 128)),
            *[hexfield(pack_vector(mu_re[r], mu_im[r]), 256) for r in range(task["nre"])])
    for handle in files.values():
        handle.write()


def pack_prior(values):
    word = 0
    for position, value in enumerate(values):
        word |= (int(value) & 0xFF) << (8 * position)
    return word


def random_solve(rng, task, pset_index):
    solve = {"pset": pset_index, "flag": int(rng.random() < 0.1), "bexp": int(rng.integers(0, 47)),
             "sinrm": [0] * 8, "sinre": [0] * 8, "db": [0] * 8}
    for k in range(task["nl"]):
        if rng.random() < 0.1:
            solve["db"][k] = -32768
            continue
        solve["sinrm"][k] = int(rng.integers(1 << 15, 1 << 16))
        solve["sinre"][k] = int(rng.integers(-24, 24))
        solve["db"][k] = int(rng.integers(-32768, 32768))
    return solve


def gen_dmp(args, rng):
    if args.case in PREC_CASES:
        gen_dmp_prec(args, rng)
        return
    if args.case == "sinr_cap":
        gen_dmp_sinr_cap(args, rng)
        return
    source = TaskSource(rng, feedback_share=0.5)
    files = {name: VectorFile(args.out, name) for name in ("dmp_in.txt", "dmp_out.txt")}
    for index in range(args.count):
        write_dmp_task(args, rng, files, case_task(args.case, source, index), index)
    for handle in files.values():
        handle.write()


def write_dmp_task(args, rng, files, task, index):
    nl = task["nl"]
    priors = None
    if args.case == "random" and rng.random() < 0.2:
        # extreme SINR terms and x over the whole s2.13 range
        solve = random_solve(rng, task, index % 3)
        x_re = rng.integers(-(1 << 15), 1 << 15, size=(task["nre"], nl))
        x_im = rng.integers(-(1 << 15), 1 << 15, size=(task["nre"], nl))
        if task["pass"] == 1:
            priors = rng.integers(-128, 128, size=(task["nre"], task["bpr"]))
    else:
        if task["pass"] == 1:
            segment, priors, floor = feedback_chain(rng, task, args.case)
            mu_re, mu_im, variance = thm_model.mapper_task(task, priors, priors, floor)
        else:
            segment = random_segment(rng, task, **case_segment(args.case, rng))
            mu_re = mu_im = variance = None
        front = thm_model.array_a_task(
            nl, b"".join(beat.to_bytes(64, "little") for beat in channel_beats(segment, nl)),
            [beat.to_bytes(64, "little") for beat in sample_beats(segment)])
        solve, _, x_re, x_im = thm_model.solve_task(task, front, variance, mu_re, mu_im,
                                                    front["b_re"], front["b_im"], index % 3)
    write_dmp_blocks(files, task, solve, x_re, x_im, priors)


def write_dmp_blocks(files, task, solve, x_re, x_im, priors):
    llr, sat_count = thm_model.demap_task(task, solve, x_re, x_im, priors)
    stok = pack_solve_token(task, solve)
    lines = [hexfield(stok, SOLVE_BITS)]
    for r in range(task["nre"]):
        prior_word = 0 if priors is None else pack_prior(priors[r])
        lines.append(fields((pack_vector(x_re[r], x_im[r]), 256), (prior_word, 8 * task["bpr"])))
    files["dmp_in.txt"].transaction(*lines)
    files["dmp_out.txt"].transaction(
        fields((stok, SOLVE_BITS), (sat_count, 16)),
        *[hexfield(pack_prior(llr[r]), 8 * task["bpr"]) for r in range(task["nre"])])
    return llr


# -----------------------------------------------------------------------------
# SINR ladders of the demapper
# -----------------------------------------------------------------------------

# Layer SINRs (M, e) on both sides of the limit 65,535 2^-3 and of 2^13,
# 2^14 and 2^16, with M = 0 at an exponent above 12
SINR_LADDER = ((0, 0), (0, 20), (32768, 6), (32768, 9), (32768, 11), (32768, 12), (49152, 12), (65534, 12),
               (65535, 12), (32768, 13), (32769, 13), (49152, 13), (65535, 13), (32768, 14), (32769, 14),
               (65535, 15), (32768, 16), (32769, 16), (65535, 16), (32768, 17), (32769, 17), (40000, 24),
               (65535, 40), (32768, 100), (65535, 127))
SINR_LIMIT = (65535, 12)
DMP_CASES = ("sinr_cap",)

# Groups: Qm, pass, priors, NL and NSYM
LADDER_GROUPS = ([(qm, 0, "none", 8, 12) for qm in (2, 4, 6, 8)] +
                 [(qm, 1, "zero", 8, 12) for qm in (2, 4, 6, 8)] +
                 [(qm, 1, "random", 8, 12) for qm in (2, 4, 6, 8)] +
                 [(8, 0, "none", 3, 5), (4, 1, "random", 5, 9), (6, 1, "saturated", 8, 12)])
LADDER_UNSATURATED_MIN = 100


def ladder_priors(rng, kind, nre, qm):
    if kind == "random":
        return rng.integers(-128, 128, size=(nre, qm))
    if kind == "saturated":
        return 127 * (1 - 2 * rng.integers(0, 2, size=(nre, qm)))
    return np.zeros((nre, qm), dtype=np.int64)


def ladder_solve(rungs, nl, flag, rng, pset_index):
    solve = {"pset": pset_index, "flag": flag, "bexp": int(rng.integers(0, 47)),
             "sinrm": [0] * 8, "sinre": [0] * 8, "db": [0] * 8}
    for layer, (mantissa, exponent) in enumerate(rungs[:nl]):
        solve["sinrm"][layer] = mantissa
        solve["sinre"][layer] = exponent
        solve["db"][layer] = int(ldl.sinr_db(mantissa, exponent)) if mantissa else -32768
    return solve


class LadderTally:
    """What the sinr_cap set holds. The generator stops unless every
    modulation on each pass has layers at the limit and at or above 2^13,
    2^14 and 2^16, and enough nonzero LLRs above the limit inside the
    byte."""

    def __init__(self):
        self.rungs = {}
        self.unsaturated = {}
        self.flagged = 0

    def add(self, qm, feedback, rung, llr):
        key = (qm, feedback)
        self.rungs.setdefault(key, set()).add(rung)
        mantissa, exponent = rung
        if mantissa and exponent > SINR_LIMIT[1]:
            inside = (np.abs(llr) > 0) & (np.abs(llr) < 127)
            self.unsaturated[key] = self.unsaturated.get(key, 0) + int(inside.sum())

    def check(self):
        missing = []
        for qm in QM_BITS:
            for feedback in (0, 1):
                rungs = self.rungs.get((qm, feedback), set())
                above = [m * 2.0 ** (e - 15) for m, e in rungs if m and e > SINR_LIMIT[1]]
                if SINR_LIMIT not in rungs or not all(any(s >= 2.0 ** p for s in above) for p in (13, 14, 16)):
                    missing.append("the ladder at Qm %d on pass %d" % (qm, feedback))
                if self.unsaturated.get((qm, feedback), 0) < LADDER_UNSATURATED_MIN:
                    missing.append("LLRs above the limit inside the byte at Qm %d on pass %d" % (qm, feedback))
        if self.flagged == 0:
            missing.append("a flagged task")
        if missing:
            raise SystemExit("dmp sinr_cap set lacks %s" % ", ".join(missing))
        print("sinr_cap: LLRs above the limit inside the byte, by Qm and pass: %s" %
              ", ".join("%d/%d %d" % (qm, feedback, self.unsaturated[(qm, feedback)])
                        for qm in QM_BITS for feedback in (0, 1)))


def gen_dmp_sinr_cap(args, rng):
    """Groups of tasks whose layers all carry the same x and priors, with
    the layer SINRs taken from the ladder in a shuffled order, so that each
    symbol meets every rung at least twice, and one flagged task a group."""
    source = TaskSource(rng, feedback_share=0.5)
    files = {name: VectorFile(args.out, name) for name in ("dmp_in.txt", "dmp_out.txt")}
    tally = LadderTally()
    plan = []
    for qm, feedback, kind, nl, nsym in LADDER_GROUPS:
        nre = 12 * nsym
        # one component in eight over the whole range
        x_re = np.repeat(stimulus.boundary_axis(rng, nre, qm, 0.125)[:, None], nl, axis=1)
        x_im = np.repeat(stimulus.boundary_axis(rng, nre, qm, 0.125)[:, None], nl, axis=1)
        priors = None if kind == "none" else np.tile(ladder_priors(rng, kind, nre, qm), (1, nl))
        deck = []
        while len(deck) < 2 * len(SINR_LADDER):
            deck.extend(SINR_LADDER[i] for i in rng.permutation(len(SINR_LADDER)))
        while len(deck) % nl:
            deck.append(SINR_LADDER[int(rng.integers(0, len(SINR_LADDER)))])
        turns = [(deck[i:i + nl], 0) for i in range(0, len(deck), nl)]
        turns.append((deck[:nl], 1))
        for rungs, flag in turns:
            plan.append((qm, feedback, nl, nsym, x_re, x_im, priors, rungs, flag))
    for position, index in enumerate(rng.permutation(len(plan))):
        qm, feedback, nl, nsym, x_re, x_im, priors, rungs, flag = plan[index]
        task = source.next(nl=nl, nsym=nsym, qm=(qm // 2 - 1) * 0x5555, feedback=bool(feedback))
        solve = ladder_solve(rungs, nl, flag, rng, position % 3)
        llr = write_dmp_blocks(files, task, solve, x_re, x_im, priors)
        if flag:
            tally.flagged += 1
            continue
        for layer, rung in enumerate(rungs):
            tally.add(qm, feedback, rung, llr[:, qm * layer:qm * (layer + 1)])
    tally.check()
    for handle in files.values():
        handle.write()


# Precoder tasks of the prec set: (kind, NL, NORM). Every NL is run under
# both normalizations, and the special kinds must show their effect.
PREC_KINDS = ([("plain", nl, norm) for norm in (0, 1) for nl in range(1, 9)] +
              [("spread", 8, 1), ("spread", 3, 1), ("zero_column", 8, 0), ("zero_column", 5, 1),
               ("saturate", 8, 1), ("saturate", 6, 1), ("pivot", 4, 0), ("pivot", 7, 1),
               ("read_err", 8, 0), ("read_err", 2, 1), ("db_carry", 6, 0), ("db_carry", 3, 1),
               ("full_range", 8, 1), ("full_range", 5, 0)])
# Kinds whose x the demapper takes directly, with the exponents f_k drawn
# within the spread of 6 that the layer exponents allow
PREC_DIRECT = ("db_carry", "full_range")


def prec_record(rng, kind, nl):
    """Channel record of one precoder PRB of the given kind."""
    spread = 20.0 if kind == "spread" else 10.0
    s_re, s_im = stimulus.quantize(stimulus.rayleigh(rng, (), nl, spread))
    lam = nl * float(stimulus.noise_variance(25.0))
    if kind == "zero_column":
        layer = int(rng.integers(0, nl))
        s_re[:, layer] = 0
        s_im[:, layer] = 0
    elif kind == "saturate":
        # a weak column on one antenna takes most of the power NL
        layer = int(rng.integers(0, nl))
        antenna = int(rng.integers(0, 16))
        s_re[:, layer] = 0
        s_im[:, layer] = 0
        s_re[antenna, layer] = int(rng.choice([-1, 1])) * int(rng.integers(150, 400))
    elif kind == "pivot":
        s_re[:, 1] = s_re[:, 0]
        s_im[:, 1] = s_im[:, 0]
        lam = 0.0
    mantissa, exponent = stimulus.encode_n0(lam)
    return precoder.pack_record(s_re, s_im, mantissa, exponent)


def prec_effect(kind, result):
    if kind == "zero_column":
        return result["znorm"] and not result["ldl_flag"]
    if kind == "saturate":
        return result["wsat"] > 0 and not result["flag"]
    if kind == "pivot":
        return result["ldl_flag"]
    if kind == "read_err":
        return result["flag"] and not result["znorm"]
    return not result["flag"]


def sum_of_squares(value):
    """Up to 32 integers below 2^15 whose squares sum to value."""
    parts = []
    while value > 0:
        root = int(np.sqrt(value))
        while root * root > value:
            root -= 1
        parts.append(min(root, (1 << 15) - 1))
        value -= parts[-1] ** 2
    if len(parts) > 32:
        sys.exit("dmp prec: %d squares do not fit one column" % len(parts))
    return parts + [0] * (32 - len(parts))


def direct_prec(rng, kind, nl, norm):
    """x and f_k given to the demapper directly, and the model's outputs.
    A db_carry column has P_k = 2^(n+1) - 1, whose dB mantissa rounds up to
    2^16 and carries into the exponent."""
    if kind == "full_range":
        z_re = rng.integers(-(1 << 15), 1 << 15, size=(16, nl))
        z_im = rng.integers(-(1 << 15), 1 << 15, size=(16, nl))
        z_re[0, 0] = -(1 << 15)
    else:
        z_re = rng.integers(-3000, 3000, size=(16, nl))
        z_im = rng.integers(-3000, 3000, size=(16, nl))
        layer = int(rng.integers(0, nl))
        parts = np.array(sum_of_squares((1 << int(rng.integers(20, 29))) - 1))
        z_re[:, layer] = parts[:16]
        z_im[:, layer] = parts[16:]
    base = int(rng.integers(-7, 57))
    exponents = [base + int(rng.integers(0, 7)) for _ in range(nl)] + [0] * (8 - nl)
    stage = precoder.normalize(z_re, z_im, np.array(exponents[:nl]), nl, norm, False)
    col_db = np.zeros(8, dtype=np.int64)
    col_db[:nl] = stage["col_db"]
    return {"z_re": z_re, "z_im": z_im, "exp": exponents, "w_re": stage["w_re"], "w_im": stage["w_im"],
            "wsat": int(stage["wsat"]), "znorm": bool(stage["znorm"]), "flag": bool(stage["znorm"]),
            "ldl_flag": False, "col_db": col_db, "bexp": int(rng.integers(0, 47)),
            "rsc": int(rng.integers(-4, 14)), "power": stage["power"]}


def drawn_prec(rng, kind, nl, norm):
    """A channel record of the kind through the whole model, drawn again
    until the kind shows its effect."""
    for _ in range(PREC_TRIES):
        result = precoder.precoder_task(nl, prec_record(rng, kind, nl), norm, kind == "read_err")
        if prec_effect(kind, result):
            return result
    sys.exit("dmp prec: no %s PRB at NL = %d shows its effect in %d draws" % (kind, nl, PREC_TRIES))


def write_prec_task(rng, files, task, kind, pset_index):
    nl = task["nl"]
    if kind in PREC_DIRECT:
        result = direct_prec(rng, kind, nl, task["norm"])
        if kind == "db_carry" and not np.any(np.isin(result["power"], [(1 << k) - 1 for k in range(20, 29)])):
            sys.exit("dmp prec: no column of the db_carry PRB carries")
    else:
        result = drawn_prec(rng, kind, nl, task["norm"])
    solve_in = {"pset": pset_index, "flag": int(result["ldl_flag"]), "bexp": result["bexp"], "rsc": result["rsc"],
                "sinrm": [0] * 8, "sinre": result["exp"], "db": [0] * 8}
    solve_out = dict(solve_in, flag=int(result["flag"]), znorm=int(result["znorm"]), wsat=result["wsat"],
                     db=[int(value) for value in result["col_db"]])
    files["dmp_in.txt"].transaction(
        hexfield(pack_solve_token(task, solve_in), SOLVE_BITS),
        *[fields((pack_vector(result["z_re"][m], result["z_im"][m]), 256), (0, 8)) for m in range(16)])
    files["dmp_out.txt"].transaction(
        fields((pack_solve_token(task, solve_out), SOLVE_BITS), (solve_out["wsat"], 16)),
        *[hexfield(pack_vector(result["w_re"][m], result["w_im"][m]), 32 * nl) for m in range(16)])
    return result


def gen_dmp_prec(args, rng):
    """Precoder PRBs between first-pass and feedback tasks, with runs of
    PRBs back to back."""
    source = TaskSource(rng, feedback_share=0.5)
    files = {name: VectorFile(args.out, name) for name in ("dmp_in.txt", "dmp_out.txt")}
    if args.case == "prec_rate":
        # the rate run: PRBs at NL = 8 alone, half of them under each normalization
        kinds = [("plain", 8, index % 2) for index in range(PREC_RATE_PRBS)]
        others = 0
    else:
        kinds = [PREC_KINDS[i] for i in rng.permutation(len(PREC_KINDS))]
        others = max(args.count - len(kinds), 8)
    order = ["prec"] * len(kinds) + ["detector"] * others
    order = [order[i] for i in rng.permutation(len(order))]
    seq = 0
    llr_base = int(rng.integers(0, 1 << 24)) * 64
    for index, which in enumerate(order):
        if which == "detector":
            write_dmp_task(args, rng, files, source.next(feedback=bool(index % 2)), index)
            continue
        kind, nl, norm = kinds.pop()
        task = {"ctx": 1, "pass": 0, "first": int(seq == 0), "last": 0, "err": int(kind == "read_err"),
                "occ": 0, "prb": int(rng.integers(0, 273)), "nl": nl, "nsym": 0, "nre": PREC_RE, "qm": 0,
                "bpr": 0, "seq": seq, "mfa": 0, "llra": llr_base + 64 * nl * seq, "sta": 32 * seq,
                "prec": 1, "norm": norm}
        write_prec_task(rng, files, task, kind, index % 3)
        seq += 1
    for handle in files.values():
        handle.write()


# -----------------------------------------------------------------------------
# Precoder tasks of array A and the LDL unit
# -----------------------------------------------------------------------------

PREC_CASES = ("prec", "prec_rate")
PREC_UNITS = {"prec": ("mfg", "ldl", "dmp"), "prec_rate": ("dmp",)}

# Channels of precoder tasks: Rayleigh at an RZF lambda, a zero column, a
# column with an entry at -32768 (RSC down to -1), a full-scale column
# (T_kk = 2^35, RSC = -4), a faint channel of a few unit entries (RSC up to
# 13), two identical columns at a lambda that flags the pivot, and
# zero-forcing with lambda = 0 (flagged with a zero column)
FRONT_KINDS = ("random", "zero_column", "peak_column", "full_scale", "faint", "twin_columns", "zero_forcing")
FRONT_SHARES = (0.35, 0.1, 0.15, 0.1, 0.1, 0.1, 0.1)


def precoder_token(source, nl):
    """A task of a precoder job with the fields of the microarchitecture
    chapter, section 2.2."""
    task = source.next(nl=nl, feedback=False)
    task.update({"prec": 1, "norm": int(source.rng.integers(0, 2)), "occ": 0, "nsym": 0,
                 "nre": thm_model.PRECODER_RE,
                 "qm": 0, "bpr": 0, "mfa": 0, "rank": 0, "irc": 0})
    return task


def precoder_channel(rng, nl, kind):
    """S and the encoded lambda of one PRB."""
    snr_db = rng.uniform(0, 40)
    h = stimulus.rayleigh(rng, (), nl, rng.uniform(0, 20))
    s_re, s_im = stimulus.quantize(h)
    lam = nl * float(stimulus.noise_variance(snr_db))
    layer = int(rng.integers(0, nl))
    if kind == "zero_column":
        s_re[:, layer] = 0
        s_im[:, layer] = 0
    elif kind == "peak_column":
        stream = int(rng.integers(0, 16))
        target = s_re if rng.random() < 0.5 else s_im
        target[stream, layer] = -(1 << 15)
    elif kind == "full_scale":
        s_re[:, layer] = -(1 << 15)
        s_im[:, layer] = -(1 << 15)
    elif kind == "faint":
        s_re = rng.integers(-1, 2, size=(16, nl)) * (rng.random((16, nl)) < 0.2)
        s_im = rng.integers(-1, 2, size=(16, nl)) * (rng.random((16, nl)) < 0.2)
        lam = float(rng.uniform(0, 4))
    elif kind == "twin_columns" and nl >= 2:
        other = (layer + 1) % nl
        s_re[:, other] = s_re[:, layer]
        s_im[:, other] = s_im[:, layer]
        peak = max(int(np.sum(s_re[:, k] ** 2 + s_im[:, k] ** 2)) for k in range(nl))
        lam = peak * precoder.TWIN_FLAG * rng.uniform(0.01, 1.0)
    elif kind == "zero_forcing":
        lam = 0.0
        if rng.random() < 0.5:
            s_re[:, layer] = 0
            s_im[:, layer] = 0
    n0_mant, n0_exp = stimulus.encode_n0(lam, rng)
    return s_re.astype(np.int64), s_im.astype(np.int64), n0_mant, n0_exp


def precoder_unit_task(rng, source, nl, kind):
    """Token, channel beats and the model's values of one precoder task.
    The Gram values come from the first-pass model and must agree with the
    precoder model's block exponent and N0~."""
    task = precoder_token(source, nl)
    s_re, s_im, n0_mant, n0_exp = precoder_channel(rng, nl, kind)
    record = precoder.pack_record(s_re, s_im, n0_mant, n0_exp)
    result = precoder.precoder_task(nl, record, task["norm"], False)
    front = thm_model.array_a_task(nl, record, [])
    if front["bexp"] != result["bexp"] or front["n0t"] != result["n0t"]:
        raise SystemExit("precoder task: the models disagree on s or N0~")
    chan = [int.from_bytes(record[64 * b:64 * b + 64], "little") for b in range(nl + 1)]
    return task, chan, front, result


def gen_mfg_prec(args, rng):
    """Array A on precoder tasks of 1 to 8 layers between tasks with and
    without IRC. A precoder task sends no sample and no store beat, its
    Gram line adds RSC, and its 16 segment vectors are the model's b~."""
    source = TaskSource(rng, feedback_share=0.0)
    names = ("mfg_in.txt", "mfg_gram.txt", "mfg_hhy.txt", "mfg_irc.txt")
    files = {name: VectorFile(args.out, name) for name in names}
    prec_pick = len(MFG_IRC_KINDS)
    seen = set()
    for index in range(args.count):
        if index % 2 == 1:
            pick = int(rng.choice(len(MFG_IRC_KINDS), p=MFG_IRC_SHARES))
            task, chan, samples, out, s, n0t, entries, hhy, fsat, cflag, irc_lines = mfg_irc_lines(
                rng, source, MFG_IRC_KINDS[pick])
            write_mfg_task(files, task, chan, samples, out, s, n0t, entries, hhy, fsat)
            files["mfg_irc.txt"].transaction(fields((pick, 4), (cflag, 1)), *irc_lines)
            continue
        turn = index // 2
        nl = 1 + turn % 8
        kind = FRONT_KINDS[turn] if turn < len(FRONT_KINDS) else str(rng.choice(FRONT_KINDS, p=FRONT_SHARES))
        task, chan, front, result = precoder_unit_task(rng, source, nl, kind)
        seen.add(kind)
        entries = [(int(front["tt_re"][i, j]), int(front["tt_im"][i, j])) for i in range(nl) for j in range(i, nl)]
        hhy = [(result["rhs_re"][m], result["rhs_im"][m]) for m in range(16)]
        write_mfg_task(files, task, [(0, beat) for beat in chan], [], dict(task), result["bexp"], result["n0t"],
                       entries, hhy, 0, extra=((result["rsc"], 5),))
        files["mfg_irc.txt"].transaction(fields((prec_pick, 4), (0, 1)))
    if seen != set(FRONT_KINDS):
        raise SystemExit("mfg prec set lacks %s" % ", ".join(sorted(set(FRONT_KINDS) - seen)))
    for handle in files.values():
        handle.write()


def gen_ldl_prec(args, rng):
    """The LDL unit on precoder tasks between first-pass and feedback tasks.
    The input line of a precoder task adds RSC, and its Solve token and
    parameter set are the precoder model's."""
    source = TaskSource(rng, feedback_share=0.5)
    files = {name: VectorFile(args.out, name) for name in ("ldl_in.txt", "ldl_out.txt")}
    counts = {"flagged": 0, "unflagged": 0}
    for index in range(args.count):
        pset_index = index % PARAMETER_SETS
        if index % 3 == 2:
            task = source.next()
            nl = task["nl"]
            segment = random_segment(rng, task)
            _, _, tt_re, tt_im, n0t, s = arrays.gram(segment["h_re"], segment["h_im"],
                                                     segment["n0_mant"], segment["n0_exp"])
            variance = random_variances(rng, nl, "random") if task["pass"] == 1 else None
            result = ldl.ldl_task(nl, tt_re, tt_im, n0t, variance)
            var_word = 0 if variance is None else pack_vector_u16(variance)
            head = fields((pack_token(task), TOKEN_BITS), (int(s), 6), (int(n0t), 24), (var_word, 128))
            stok = pack_solve_token(task, solve_fields(result, pset_index, int(s)))
            pset = result["pset"]
        else:
            turn = index - index // 3
            nl = 1 + turn % 8
            kind = FRONT_KINDS[turn] if turn < len(FRONT_KINDS) else str(rng.choice(FRONT_KINDS, p=FRONT_SHARES))
            task, _, front, result = precoder_unit_task(rng, source, nl, kind)
            tt_re, tt_im = front["tt_re"], front["tt_im"]
            flag = int(result["ldl_flag"])
            counts["flagged" if flag else "unflagged"] += 1
            head = fields((pack_token(task), TOKEN_BITS), (result["bexp"], 6), (result["n0t"], 24), (0, 128),
                          (result["rsc"], 5))
            stok = pack_solve_token(task, {"pset": pset_index, "flag": flag, "bexp": result["bexp"],
                                           "rsc": result["rsc"], "sinrm": [0] * 8, "sinre": result["exp"],
                                           "db": [0] * 8})
            pset = result["pset"]
        files["ldl_in.txt"].transaction(
            head, *[fields((int(tt_re[i, j]) & 0xFFFFFF | (int(tt_im[i, j]) & 0xFFFFFF) << 24, 48))
                    for i in range(nl) for j in range(i, nl)])
        files["ldl_out.txt"].transaction(hexfield(stok, SOLVE_BITS),
                                         *[hexfield(word, 36) for word in pack_pset(pset, nl)])
    print("ldl prec: %d flagged and %d unflagged precoder tasks" % (counts["flagged"], counts["unflagged"]))
    if not counts["flagged"] or not counts["unflagged"]:
        raise SystemExit("ldl prec set lacks flagged or unflagged precoder tasks")
    for handle in files.values():
        handle.write()


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------

GENERATORS = {"mfg": gen_mfg, "ldl": gen_ldl, "sub": gen_sub, "dmp": gen_dmp, "map": gen_map}


def main():
    parser = argparse.ArgumentParser(description="Write unit or top-level vector files.")
    parser.add_argument("unit", choices=sorted(GENERATORS) + ["top"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=100)
    parser.add_argument("--case", default="random")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    if args.unit == "top":
        import irc_cases
        import prec_cases
        import random_errors
        import random_jobs
        import reg_rules
        import top_cases
        errors = random_errors.register(args.case) or reg_rules.register(args.case)
        if errors:
            errors(args, rng)
            return
        random_jobs.register(top_cases.CASES, args.case)
        irc_cases.register(top_cases.CASES, args.case)
        prec_cases.register(top_cases.CASES, args.case)
        top_cases.generate(args, rng)
        return
    if args.case in IRC_CASES:
        if args.unit not in IRC_UNITS[args.case]:
            parser.error("case %s is made for %s only" % (args.case, " and ".join(IRC_UNITS[args.case])))
    elif args.case in PREC_CASES:
        if args.unit not in PREC_UNITS[args.case]:
            parser.error("case %s is made for %s only" % (args.case, " and ".join(PREC_UNITS[args.case])))
    elif args.case in DMP_CASES:
        if args.unit != "dmp":
            parser.error("case %s is made for dmp only" % args.case)
    elif args.case not in UNIT_CASES:
        parser.error("unknown case %s, expected one of %s" %
                     (args.case, ", ".join(UNIT_CASES + IRC_CASES + PREC_CASES + DMP_CASES)))
    GENERATORS[args.unit](args, rng)


if __name__ == "__main__":
    main()
