# =============================================================================
# thm_model.py : transaction-level model of the detector
# =============================================================================

import numpy as np

import arrays
import irc
import ldl
import softbits
from formats import (QM_BITS, bytes_per_re, pack_complex, unpack_cov_record, pack_white_record,
                     unpack_white_record, COV_OFFSET, COV_BYTES, WHITE_BYTES)

NPRB = 273
NSC = 3276
CHAN_STRIDE = 576
MF_STRIDE = 4992
IRC_CHAN_STRIDE = 1152
IRC_MF_STRIDE = 5376
WHITE_OFFSET = 4992

ST_DONE = 0
ST_ABORTED = 1
ST_DESC_ERR = 2
ST_FETCH_ERR = 3
ST_READ_ERR = 4
ST_WRITE_ERR = 5

BUFFERS = ("y", "chan", "mf", "prior", "llr", "stat")
FIRST_PASS_BUFFERS = ("y", "chan", "mf", "llr", "stat")
FEEDBACK_BUFFERS = ("chan", "mf", "prior", "llr", "stat")
IRC_FEEDBACK_BUFFERS = ("mf", "prior", "llr", "stat")
PRECODER_BUFFERS = ("chan", "llr", "stat")

PRECODER_RE = 16
WEIGHT_BYTES = 64


def strides(desc):
    """CHAN and MF segment strides of a job."""
    if desc.get("irc"):
        return IRC_CHAN_STRIDE, IRC_MF_STRIDE
    return CHAN_STRIDE, MF_STRIDE


def used_buffers(desc):
    if desc.get("prec"):
        return PRECODER_BUFFERS
    if not desc["pass"]:
        return FIRST_PASS_BUFFERS
    return IRC_FEEDBACK_BUFFERS if desc.get("irc") else FEEDBACK_BUFFERS


# -----------------------------------------------------------------------------
# Memory
# -----------------------------------------------------------------------------

class Memory:
    """Sparse byte memory of 64-byte beats. Reads of beats listed in
    read_faults return zero and report the failure. A beat in counted fails
    on its first read only ("first") or on every read after the first
    ("later")."""

    def __init__(self, read_faults=(), counted=None):
        self.beats = {}
        self.read_faults = set(read_faults)
        self.counted = dict(counted or {})
        self.reads = {}

    def _beat(self, address):
        return self.beats.setdefault(address, bytearray(64))

    def write(self, address, data):
        position = 0
        while position < len(data):
            where = address + position
            offset = where % 64
            count = min(64 - offset, len(data) - position)
            self._beat(where - offset)[offset:offset + count] = data[position:position + count]
            position += count

    def read(self, address, length):
        data = bytearray(length)
        failed = False
        position = 0
        while position < length:
            where = address + position
            offset = where % 64
            count = min(64 - offset, length - position)
            beat = where - offset
            if beat in self.counted:
                self.reads[beat] = self.reads.get(beat, 0) + 1
            if beat in self.read_faults or self.counted_fails(beat):
                failed = True
            elif beat in self.beats:
                data[position:position + count] = self.beats[beat][offset:offset + count]
            position += count
        return bytes(data), failed

    def counted_fails(self, beat):
        if beat not in self.counted:
            return False
        first = self.reads[beat] == 1
        return first if self.counted[beat] == "first" else not first

    def write_beats(self, beats):
        for address, value, mask in beats:
            content = value.to_bytes(64, "little")
            target = self._beat(address)
            if mask == (1 << 64) - 1:
                target[:] = content
                continue
            for offset in range(64):
                if mask >> offset & 1:
                    target[offset] = content[offset]


def words_of(data):
    return [int.from_bytes(data[i:i + 4], "little") for i in range(0, len(data), 4)]


def complex_of(data, count):
    values = np.frombuffer(bytes(data[:4 * count]), dtype="<i2").astype(np.int64)
    return values[0::2], values[1::2]


# -----------------------------------------------------------------------------
# Per-task arithmetic chain
# -----------------------------------------------------------------------------

def channel_columns(nl, chan):
    h_re = np.zeros((16, nl), dtype=np.int64)
    h_im = np.zeros((16, nl), dtype=np.int64)
    for layer in range(nl):
        h_re[:, layer], h_im[:, layer] = complex_of(chan[64 * (layer + 1):], 16)
    return h_re, h_im


def array_a_task(nl, chan, samples):
    """chan: the channel record bytes, samples: list of 64-byte RE beats
    (empty on a feedback task)."""
    n0_word = words_of(chan[:4])[0]
    n0_mant = n0_word & 0xFFFF
    n0_exp = (n0_word >> 16) & 0x1F
    h_re, h_im = channel_columns(nl, chan)
    _, _, tt_re, tt_im, n0t, s = arrays.gram(h_re, h_im, n0_mant, n0_exp)
    result = {"bexp": int(s), "n0t": int(n0t), "tt_re": tt_re, "tt_im": tt_im, "fsat": 0,
              "b_re": None, "b_im": None}
    if samples:
        y = [complex_of(beat, 16) for beat in samples]
        y_re = np.array([re for re, _ in y])
        y_im = np.array([im for _, im in y])
        b_re, b_im, count = arrays.matched_filter(h_re, h_im, y_re, y_im, s)
        result.update({"b_re": b_re, "b_im": b_im, "fsat": int(count)})
    return result


def irc_front_task(nl, chan, samples, cov_failed=False):
    """First pass of an IRC task: chan is the 1,152-byte record, samples
    as for array_a_task. A failed COV read gives R = 0. Returns the
    array A result with T~_w, N0~_w, s_w, the covariance flag, the
    whitening set, X~ and the whitened Gram record."""
    h_re, h_im = channel_columns(nl, chan)
    cov = bytes(COV_BYTES) if cov_failed else chan[COV_OFFSET:COV_OFFSET + COV_BYTES]
    r_re, r_im, r_exp = unpack_cov_record(cov)
    y_re = y_im = None
    if samples:
        y = [complex_of(beat, 16) for beat in samples]
        y_re = np.array([re for re, _ in y])
        y_im = np.array([im for _, im in y])
    front = irc.first_pass(h_re, h_im, r_re, r_im, r_exp, y_re, y_im)
    white = front["white"]
    result = {"bexp": int(white["s"]), "n0t": int(white["n0t"]), "tt_re": white["tt_re"],
              "tt_im": white["tt_im"], "cflag": int(white["flag"]), "fsat": int(front["fsat"]),
              "b_re": front["b_re"], "b_im": front["b_im"], "wset": front["wset"], "white": white,
              "h_re": h_re, "h_im": h_im}
    result["record"] = pack_white_record(white["tt_re"], white["tt_im"], white["n0t"], white["s"],
                                         white["flag"], nl)
    return result


def irc_record_task(nl, record):
    """Feedback pass of an IRC task from its whitened Gram record."""
    tt_re, tt_im, n0t, bexp, cflag = unpack_white_record(record, nl)
    return {"bexp": bexp, "n0t": n0t, "tt_re": tt_re, "tt_im": tt_im, "cflag": cflag, "fsat": 0,
            "b_re": None, "b_im": None}


def layer_slices(qm_codes, nl):
    slices = []
    start = 0
    for layer in range(nl):
        qm = QM_BITS[(qm_codes >> (2 * layer)) & 3]
        slices.append((start, qm))
        start += qm
    return slices


def prior_array(data, nre, bpr):
    return np.frombuffer(bytes(data), dtype=np.int8).astype(np.int64).reshape(nre, bpr)


def mapper_task(task, priors_mu, priors_var, floor):
    """mu (NRE, NL) and the u2.14 variances (NL) of a feedback task. The
    two prior arrays differ only where a PRI1 beat failed."""
    nl = task["nl"]
    nre = task["nre"]
    mu_re = np.zeros((nre, nl), dtype=np.int64)
    mu_im = np.zeros((nre, nl), dtype=np.int64)
    variance = np.zeros(nl, dtype=np.int64)
    for layer, (start, qm) in enumerate(layer_slices(task["qm"], nl)):
        mu_re[:, layer], mu_im[:, layer], _ = softbits.mean_symbol(priors_mu[:, start:start + qm], qm)
        _, _, v = softbits.mean_symbol(priors_var[:, start:start + qm], qm)
        variance[layer] = softbits.segment_variance(int(v.sum()), qm, task["nsym"], floor)
    return mu_re, mu_im, variance


def demap_task(task, solve, x_re, x_im, priors=None):
    """LLR bytes (NRE, BPR) and the saturation count of a task."""
    nre = task["nre"]
    bpr = task["bpr"]
    out = np.zeros((nre, bpr), dtype=np.int64)
    if solve["flag"]:
        return out, 0
    count = 0
    for layer, (start, qm) in enumerate(layer_slices(task["qm"], task["nl"])):
        prior = None if priors is None else priors[:, start:start + qm]
        llr, sat = softbits.demap_layer(x_re[:, layer], x_im[:, layer], solve["sinrm"][layer],
                                        solve["sinre"][layer], qm, prior)
        out[:, start:start + qm] = llr
        count += int(sat.sum())
    return out, count


def solve_task(task, front, variance, mu_re, mu_im, b_re, b_im, pset_index):
    """LDL unit and array B of one task. front is the array A result.
    Returns the Solve fields, the LDL result and x."""
    nl = task["nl"]
    if "cflag" in front:
        result = irc.factor_task(nl, front["tt_re"], front["tt_im"], front["n0t"], variance, front["cflag"])
    else:
        result = ldl.ldl_task(nl, front["tt_re"], front["tt_im"], front["n0t"], variance)
    solve = {"pset": pset_index, "flag": result["flag"], "bexp": front["bexp"],
             "cov_flag": result.get("cov_flag", 0),
             "sinrm": result["sinrm"], "sinre": result["sinre"], "db": result["db"]}
    pset = {name: np.array(value, dtype=np.int64) for name, value in result["pset"].items()}
    x_re, x_im = arrays.array_b(pset, b_re, b_im, mu_re, mu_im)
    return solve, result, x_re, x_im


# -----------------------------------------------------------------------------
# Descriptor
# -----------------------------------------------------------------------------

def decode_descriptor(data):
    words = words_of(data)
    desc = {
        "tag": words[0],
        "pass": words[1] & 1,
        "irc": (words[1] >> 1) & 1,
        "prec": (words[1] >> 2) & 1,
        "norm": (words[1] >> 3) & 1,
        "nl": (words[1] >> 4) & 0xF,
        "nranges": ((words[1] >> 8) & 7) + 1,
        "floor": (words[1] >> 16) & 0xFFFF,
        "qm": words[2] & 0xFFFF,
        "mask": words[3] & 0x3FFF,
        "first_sym": (words[3] >> 16) & 0xF,
        "last_sym": (words[3] >> 20) & 0xF,
    }
    desc["ranges"] = [(words[4 + r] & 0x1FF, (words[4 + r] >> 16) & 0x1FF) for r in range(desc["nranges"])]
    for index, name in enumerate(BUFFERS):
        low, high, size = words[12 + 3 * index:15 + 3 * index]
        desc[name] = ((high & 0xFF) << 32 | low, size)
    return desc


def encode_descriptor(desc):
    words = [0] * 32
    words[0] = desc["tag"]
    words[1] = (desc["pass"] | desc.get("irc", 0) << 1 | desc.get("prec", 0) << 2 | desc.get("norm", 0) << 3 |
                (desc["nl"] & 0xF) << 4 | ((len(desc["ranges"]) - 1) & 7) << 8 | desc["floor"] << 16)
    words[2] = desc["qm"]
    words[3] = desc["mask"] | desc["first_sym"] << 16 | desc["last_sym"] << 20
    for index, (first, last) in enumerate(desc["ranges"]):
        words[4 + index] = first | last << 16
    for index, name in enumerate(BUFFERS):
        base, size = desc.get(name, (0, 0))
        words[12 + 3 * index] = base & 0xFFFFFFFF
        words[13 + 3 * index] = base >> 32
        words[14 + 3 * index] = size
    return b"".join(word.to_bytes(4, "little") for word in words)


def dmrs_runs(mask):
    runs = []
    symbol = 0
    while symbol < 14:
        if mask >> symbol & 1:
            start = symbol
            while symbol < 14 and mask >> symbol & 1:
                symbol += 1
            runs.append((start, symbol - 1))
        else:
            symbol += 1
    return runs


def serving(mask):
    """Occasion and rank of every non-DMRS symbol of the slot."""
    runs = dmrs_runs(mask)
    occasion = {}
    rank = {}
    count = [0] * len(runs)
    for symbol in range(14):
        if mask >> symbol & 1:
            continue
        distances = [min(abs(symbol - start), abs(symbol - end)) for start, end in runs]
        best = min(range(len(runs)), key=lambda o: (distances[o], o))
        occasion[symbol] = best
        rank[symbol] = count[best]
        count[best] += 1
    return runs, occasion, rank


def check_descriptor(desc):
    """Returns a list of the failed checks, empty for a good descriptor,
    and the plan of the job."""
    failures = []
    if desc["nl"] == 0 or desc["nl"] > 8:
        failures.append("nl")
    previous = None
    for first, last in desc["ranges"]:
        if last < first or last > NPRB - 1:
            failures.append("range")
        if previous is not None and first <= previous:
            failures.append("range_order")
        previous = last
    if desc.get("prec"):
        if desc.get("irc") or desc["pass"]:
            failures.append("prec_mode")
    else:
        failures += symbol_failures(desc)
    if failures:
        return failures, None

    plan = plan_job(desc)
    for name in used_buffers(desc):
        base, size = desc[name]
        if base % 64:
            failures.append("align_" + name)
        if size < plan["need"][name]:
            failures.append("size_" + name)
    if desc["pass"] and desc["floor"] == 0:
        failures.append("floor")
    return failures, plan


def symbol_failures(desc):
    failures = []
    if desc["last_sym"] < desc["first_sym"] or desc["last_sym"] > 13:
        failures.append("window")
    mask = desc["mask"]
    runs = dmrs_runs(mask)
    window = [s for s in range(desc["first_sym"], min(desc["last_sym"], 13) + 1)]
    data_symbols = [s for s in window if not mask >> s & 1]
    if mask == 0 or len(runs) > 4 or not data_symbols:
        failures.append("dmrs")
    if len(data_symbols) > 12:
        failures.append("window_size")
    return failures


def plan_job(desc):
    """Tasks of a well-formed job, in issue order, and the buffer needs."""
    if desc.get("prec"):
        return plan_precoder(desc)
    mask = desc["mask"]
    runs, occasion, rank = serving(mask)
    window = range(desc["first_sym"], desc["last_sym"] + 1)
    nl = desc["nl"]
    qm = desc["qm"] & ((1 << (2 * nl)) - 1)
    bpr = bytes_per_re(qm, nl)
    irc_mode = int(bool(desc.get("irc")))
    chan_stride, mf_stride = strides(desc)
    tasks = []
    need = dict.fromkeys(BUFFERS, 0)
    llr_offset = 0
    for occ in range(len(runs)):
        symbols = [s for s in window if not mask >> s & 1 and occasion[s] == occ]
        if not symbols:
            continue
        q0 = rank[symbols[0]]
        for first, last in desc["ranges"]:
            for prb in range(first, last + 1):
                seg = NPRB * occ + prb
                nre = 12 * len(symbols)
                task = {
                    "pass": desc["pass"], "irc": irc_mode, "first": int(not tasks), "last": 0, "err": 0,
                    "occ": occ, "prb": prb, "nl": nl, "nsym": len(symbols), "nre": nre,
                    "qm": qm, "bpr": bpr, "seq": len(tasks), "symbols": symbols,
                    "mfa": desc["mf"][0] + mf_stride * seg + 384 * q0,
                    "white_addr": desc["mf"][0] + mf_stride * seg + WHITE_OFFSET,
                    "llra": desc["llr"][0] + llr_offset,
                    "sta": desc["stat"][0] + 32 * len(tasks),
                    "chan_addr": desc["chan"][0] + chan_stride * seg,
                    "prior_addr": desc["prior"][0] + llr_offset,
                }
                llr_offset += nre * bpr
                tasks.append(task)
                if not irc_mode:
                    need["chan"] = max(need["chan"], CHAN_STRIDE * seg + 64 * (nl + 1))
                    need["mf"] = max(need["mf"], task["mfa"] - desc["mf"][0] + 32 * nre)
                else:
                    # the first pass reads the whole covariance half, and
                    # both passes reach the whitened Gram record
                    if not desc["pass"]:
                        need["chan"] = max(need["chan"], IRC_CHAN_STRIDE * (seg + 1))
                    need["mf"] = max(need["mf"], IRC_MF_STRIDE * (seg + 1))
                need["y"] = max(need["y"], 64 * (NSC * symbols[-1] + 12 * prb + 12))
    if tasks:
        tasks[-1]["last"] = 1
    need["llr"] = need["prior"] = llr_offset
    need["stat"] = 32 * len(tasks)
    return {"tasks": tasks, "need": need, "bpr": bpr}


def plan_precoder(desc):
    """One task per PRB of the ranges, each the 16 right-hand sides of one
    channel record of occasion 0."""
    nl = desc["nl"]
    tasks = []
    need = dict.fromkeys(BUFFERS, 0)
    for first, last in desc["ranges"]:
        for prb in range(first, last + 1):
            seq = len(tasks)
            tasks.append({
                "pass": 0, "irc": 0, "prec": 1, "norm": desc.get("norm", 0), "first": int(not tasks), "last": 0,
                "err": 0, "occ": 0, "prb": prb, "nl": nl, "nsym": 0, "nre": PRECODER_RE, "qm": 0, "bpr": 0,
                "seq": seq, "symbols": [], "mfa": 0, "llra": desc["llr"][0] + WEIGHT_BYTES * nl * seq,
                "sta": desc["stat"][0] + 32 * seq, "chan_addr": desc["chan"][0] + CHAN_STRIDE * prb,
            })
            need["chan"] = max(need["chan"], CHAN_STRIDE * prb + 64 * (nl + 1))
    if tasks:
        tasks[-1]["last"] = 1
    need["llr"] = WEIGHT_BYTES * nl * len(tasks)
    need["stat"] = 32 * len(tasks)
    return {"tasks": tasks, "need": need, "bpr": 0}


# -----------------------------------------------------------------------------
# Job
# -----------------------------------------------------------------------------

def pack_words(words):
    return sum((word & 0xFFFFFFFF) << (32 * index) for index, word in enumerate(words))


def stat_record(task, solve, llr_sat, hhy_sat, read_err):
    word0 = (task["prb"] | task["occ"] << 9 | solve["flag"] << 11 | int(read_err) << 12 |
             solve.get("cov_flag", 0) << 13 | solve.get("znorm", 0) << 14 | task["nre"] << 16 |
             solve["bexp"] << 24)
    words = [word0, (llr_sat & 0xFFFF) | (hhy_sat & 0xFFFF) << 16, 0, 0, 0, 0, 0, 0]
    if not solve["flag"]:
        for layer in range(task["nl"]):
            words[2 + layer // 2] |= (solve["db"][layer] & 0xFFFF) << (16 * (layer % 2))
    return b"".join(word.to_bytes(4, "little") for word in words)


class JobSums:
    def __init__(self):
        self.tasks = 0
        self.flagged = 0
        self.llr_sat = 0
        self.hhy_sat = 0
        self.db_sum = [0] * 8
        self.unflagged = 0
        self.cov_flagged = 0

    def add(self, solve, nl, llr_sat, hhy_sat):
        self.tasks += 1
        self.cov_flagged += solve.get("cov_flag", 0)
        self.llr_sat += llr_sat
        self.hhy_sat += hhy_sat
        if solve["flag"]:
            self.flagged += 1
            return
        self.unflagged += 1
        for layer in range(nl):
            self.db_sum[layer] += solve["db"][layer]

    def mean_db(self):
        return [mean_db(total, self.unflagged) for total in self.db_sum]


def mean_db(total, count):
    if count == 0:
        return 0
    # rounds half up, as rnd does
    return (2 * total + count) // (2 * count)


def completion_entry(tag, index, ring, status, sums):
    words = [0] * 16
    words[0] = tag
    words[1] = index | ring << 16 | status << 24
    words[2] = (sums.tasks & 0xFFFF) | (sums.flagged & 0xFFFF) << 16
    words[3] = sums.llr_sat & 0xFFFFFFFF
    words[4] = sums.hhy_sat & 0xFFFFFFFF
    for layer, value in enumerate(sums.mean_db()):
        words[5 + layer // 2] |= (value & 0xFFFF) << (16 * (layer % 2))
    words[9] = sums.cov_flagged & 0xFFFF
    return pack_words(words)


def beats_of(address, data):
    out = []
    start = address - address % 64
    for beat in range(start, address + len(data), 64):
        value = 0
        mask = 0
        for offset in range(64):
            position = beat + offset - address
            if 0 <= position < len(data):
                value |= data[position] << (8 * offset)
                mask |= 1 << offset
        out.append((beat, value, mask))
    return out


def run_job(memory, ring, index, descriptor_address, pset_counter):
    """Model one job. Returns the job record with its per-task writes, the
    completion entry of a full run and the partial entries. Memory is
    updated with the job's writes."""
    data, fetch_failed = memory.read(descriptor_address, 128)
    job = {"ring": ring, "index": index, "tasks": [], "parts": []}
    if fetch_failed:
        job["status"] = ST_FETCH_ERR
        job["cpl"] = completion_entry(0, index, ring, ST_FETCH_ERR, JobSums())
        return job
    desc = decode_descriptor(data)
    job["desc"] = desc
    failures, plan = check_descriptor(desc)
    job["failures"] = failures
    if failures:
        job["status"] = ST_DESC_ERR
        job["cpl"] = completion_entry(desc["tag"], index, ring, ST_DESC_ERR, JobSums())
        return job
    if desc["prec"]:
        return run_precoder(memory, job, desc, plan)

    sums = JobSums()
    status = ST_DONE
    for task in plan["tasks"]:
        nl = task["nl"]
        nre = task["nre"]
        record = None
        if task["irc"] and task["pass"]:
            # the feedback pass reads its whitened Gram record, not CHAN
            record, chan_failed = memory.read(task["white_addr"], WHITE_BYTES)
            if chan_failed:
                record = bytes(WHITE_BYTES)
            chan = None
        else:
            chan, chan_failed = memory.read(task["chan_addr"], 64 * (nl + 1))
        cov_failed = False
        if task["irc"] and not task["pass"]:
            cov, cov_failed = memory.read(task["chan_addr"] + COV_OFFSET, COV_BYTES)
            chan = chan.ljust(COV_OFFSET, b"\0") + cov
        failed = chan_failed or cov_failed
        token_err = chan_failed or cov_failed
        samples = []
        variance = mu_re = mu_im = priors = None
        if task["pass"] == 0:
            for symbol in task["symbols"]:
                data_y, y_failed = memory.read(desc["y"][0] + 64 * (NSC * symbol + 12 * task["prb"]), 768)
                token_err = token_err or y_failed
                failed = failed or y_failed
                samples.extend(data_y[64 * k:64 * k + 64] for k in range(12))
        else:
            length = nre * task["bpr"]
            pri1, pri1_failed = memory.read(task["prior_addr"], length)
            pri2, pri2_failed = memory.read(task["prior_addr"], length)
            hhy, hhy_failed = memory.read(task["mfa"], 32 * nre)
            token_err = token_err or pri1_failed
            failed = failed or pri1_failed or pri2_failed or hhy_failed
            priors = prior_array(pri2, nre, task["bpr"])
            mu_re, mu_im, variance = mapper_task(task, priors, prior_array(pri1, nre, task["bpr"]),
                                                 desc["floor"])
            values = np.frombuffer(hhy, dtype="<i2").astype(np.int64).reshape(nre, 8, 2)
            b_re = values[:, :nl, 0]
            b_im = values[:, :nl, 1]

        if not task["irc"]:
            front = array_a_task(nl, chan, samples)
        elif task["pass"]:
            front = irc_record_task(nl, record)
        else:
            front = irc_front_task(nl, chan, samples, cov_failed)
        if task["pass"] == 0:
            b_re, b_im = front["b_re"], front["b_im"]
        solve, result, x_re, x_im = solve_task(task, front, variance, mu_re, mu_im, b_re, b_im,
                                               pset_counter[0] % 3)
        pset_counter[0] += 1
        llr, llr_sat = demap_task(task, solve, x_re, x_im, priors)

        writes = []
        if task["pass"] == 0:
            mf = bytearray(32 * nre)
            for r in range(nre):
                for layer in range(nl):
                    value = pack_complex(b_re[r, layer], b_im[r, layer])
                    mf[32 * r + 4 * layer:32 * r + 4 * layer + 4] = value.to_bytes(4, "little")
            writes += beats_of(task["mfa"], bytes(mf))
            if task["irc"]:
                writes += beats_of(task["white_addr"], front["record"])
        llr_bytes = bytes((llr.reshape(-1) & 0xFF).astype(np.uint8))
        writes += beats_of(task["llra"], llr_bytes)
        writes += beats_of(task["sta"], stat_record(task, solve, llr_sat, front["fsat"], token_err))
        memory.write_beats(writes)

        # After a read error the block stops issuing, but how many tasks
        # were already issued depends on timing, so every task is modelled
        # and the testbench takes the count from the completion entry.
        if failed:
            if status != ST_READ_ERR:
                job["first_failed"] = len(job["tasks"])
            status = ST_READ_ERR
        sums.add(solve, nl, llr_sat, front["fsat"])
        job["tasks"].append({"task": task, "solve": solve, "writes": writes, "llr": llr,
                             "variance": variance, "priors": priors,
                             "x": (x_re, x_im), "ldl": result, "front": front,
                             "cov_failed": cov_failed, "record_failed": record is not None and chan_failed,
                             "sums": (sums.tasks, sums.flagged, sums.llr_sat, sums.hhy_sat,
                                      list(sums.db_sum), sums.unflagged, sums.cov_flagged)})
    job["status"] = status
    job["parts"] = [completion_entry(desc["tag"], index, ring, status, partial_sums(entry["sums"]))
                    for entry in job["tasks"]]
    job["cpl"] = completion_entry(desc["tag"], index, ring, status, sums)
    return job


def weight_bytes(result, nl):
    """Weights of one PRB, antenna-major, layer in index order."""
    data = bytearray(WEIGHT_BYTES * nl)
    for antenna in range(16):
        for layer in range(nl):
            offset = 4 * (nl * antenna + layer)
            value = pack_complex(result["w_re"][antenna][layer], result["w_im"][antenna][layer])
            data[offset:offset + 4] = value.to_bytes(4, "little")
    return bytes(data)


def run_precoder(memory, job, desc, plan):
    """Tasks of a precoder job. A failed beat of a channel record reads as
    zero and marks the task, which precoder_task then flags."""
    # imported here so that jobs without PREC need only the detector's modules
    from precoder import precoder_task

    sums = JobSums()
    status = ST_DONE
    for task in plan["tasks"]:
        nl = task["nl"]
        chan, failed = memory.read(task["chan_addr"], 64 * (nl + 1))
        result = precoder_task(nl, chan, desc["norm"], failed)
        solve = {"flag": int(bool(result["flag"])), "cov_flag": 0, "znorm": int(bool(result["znorm"])),
                 "bexp": int(result["bexp"]), "wsat": int(result["wsat"]),
                 "db": [int(value) for value in result["col_db"]]}

        writes = beats_of(task["llra"], weight_bytes(result, nl))
        writes += beats_of(task["sta"], stat_record(task, solve, solve["wsat"], 0, failed))
        memory.write_beats(writes)

        if failed:
            if status != ST_READ_ERR:
                job["first_failed"] = len(job["tasks"])
            status = ST_READ_ERR
        sums.add(solve, nl, solve["wsat"], 0)
        job["tasks"].append({"task": task, "solve": solve, "writes": writes, "result": result,
                             "read_err": failed, "cov_failed": False, "record_failed": False,
                             "sums": (sums.tasks, sums.flagged, sums.llr_sat, sums.hhy_sat,
                                      list(sums.db_sum), sums.unflagged, sums.cov_flagged)})
    job["status"] = status
    job["parts"] = [completion_entry(desc["tag"], job["index"], job["ring"], status, partial_sums(entry["sums"]))
                    for entry in job["tasks"]]
    job["cpl"] = completion_entry(desc["tag"], job["index"], job["ring"], status, sums)
    return job


def partial_sums(values):
    sums = JobSums()
    sums.tasks, sums.flagged, sums.llr_sat, sums.hhy_sat, db_sum, sums.unflagged, sums.cov_flagged = values
    sums.db_sum = list(db_sum)
    return sums
