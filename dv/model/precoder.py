# =============================================================================
# precoder.py : RZF precoder weights, bit-accurate
# =============================================================================

import math

import numpy as np

import arrays
import ldl
from fixedpoint import as_int, rnd, shl, sat, is_sat, msb

RSC_BASE = 27
EXP_OFFSET = 18
PREC_GM = 1 << 17
PREC_SH = 19

WEIGHT_BITS = 16
WEIGHT_FRAC = 14
WEIGHT_ONE = 1 << WEIGHT_FRAC
ZNORM_THRESHOLD = 1 << 12

# Two identical columns never flag at lambda >= TWIN_CLEAR times the largest
# diagonal entry of T, and always flag at lambda <= TWIN_FLAG times the
# pair's own diagonal entry.
TWIN_CLEAR = 2.0 ** -7
TWIN_FLAG = 2.0 ** -11

RSQRT_ENTRIES = 64
RSQRT_FRAC = 15
RSQRT_IN_FRAC = 16
RSQRT_OUT_FRAC = 17
DELTA_SHIFT = 11
ROOT_FRAC = 14


# -----------------------------------------------------------------------------
# Tables
# -----------------------------------------------------------------------------

def rsqrt_entry(index):
    """Seed of entry index, taken at the middle of its interval of M."""
    half = RSQRT_ENTRIES // 2
    octave, step = divmod(index, half)
    middle = 2.0 ** octave * (1 + (step + 0.5) / half)
    return int(math.floor(2.0 ** RSQRT_FRAC / math.sqrt(middle) + 0.5))


def root_entry(nl):
    """sqrt(NL) as a u1.14 mantissa and a shift of 0 or 1."""
    shift = 1 if nl >= 4 else 0
    return int(math.floor(2.0 ** ROOT_FRAC * math.sqrt(nl) / 2 ** shift + 0.5)), shift


RSQRT_TABLE = np.array([rsqrt_entry(i) for i in range(RSQRT_ENTRIES)], dtype=np.int64)
ROOT_TABLE = [root_entry(nl) for nl in range(1, 9)]


# -----------------------------------------------------------------------------
# Inverse square root
# -----------------------------------------------------------------------------

def rsqrt(value):
    """y (u1.17) and j with 1 / sqrt(value) close to y 2^(-17-j), for value > 0.
    Works elementwise on integer arrays."""
    value = as_int(value)
    half = msb(value) >> 1
    mantissa = np.where(2 * half <= RSQRT_IN_FRAC,
                        np.left_shift(value, np.maximum(RSQRT_IN_FRAC - 2 * half, 0)),
                        np.right_shift(value, np.maximum(2 * half - RSQRT_IN_FRAC, 0)))

    # seed from the octave bit and the five bits below the leading one
    upper = np.right_shift(mantissa, RSQRT_IN_FRAC + 1) & 1
    index = np.where(upper == 1, 32 + (np.right_shift(mantissa, 12) & 31), np.right_shift(mantissa, 11) & 31)
    seed = RSQRT_TABLE[index]

    # one Newton-Raphson step, y1 = y0 (1 + (1 - M y0^2) / 2)
    root = rnd(mantissa * seed, RSQRT_FRAC)
    delta = rnd((1 << 31) - root * seed, DELTA_SHIFT)
    result = np.left_shift(seed, RSQRT_OUT_FRAC - RSQRT_FRAC) + rnd(seed * delta, 19)
    return result, half, {"mantissa": mantissa, "index": index, "seed": seed, "root": root, "delta": delta}


# -----------------------------------------------------------------------------
# Array A and the LDL unit on a precoder task
# -----------------------------------------------------------------------------

def rhs_scale(t_re):
    """RSC from the largest diagonal entry of the exact T."""
    peak = np.max(np.diagonal(as_int(t_re), axis1=-2, axis2=-1), axis=-1)
    return (RSC_BASE - msb(peak)) >> 1


def right_hand_sides(s_re, s_im, rsc):
    """b~ of the 16 REs: RE m holds conj(S_m,k) 2^RSC for every layer k."""
    shift = as_int(rsc)[..., None, None]
    return sat(shl(s_re, shift), arrays.HHY_BITS), sat(shl(-as_int(s_im), shift), arrays.HHY_BITS)


def layer_exponents(nl, bexp, rsc, emin, layer_exp):
    """f_k of the Solve token (SINRE field): z of layer k is close to v 2^f_k."""
    out = [0] * 8
    for k in range(nl):
        out[k] = int(bexp) + int(rsc) + int(emin) - EXP_OFFSET - int(layer_exp[k])
    return out


def precoder_pset(nl, factor):
    """Parameter set of a precoder task: the factor program's words with the
    bias words replaced so that array B emits rnd(z, 2)."""
    pset = {name: np.array(value, dtype=np.int64) for name, value in factor["pset"].items()}
    if not factor["flag"]:
        pset["gm"] = np.full(nl, PREC_GM, dtype=np.int64)
        pset["sh"] = np.full(nl, PREC_SH, dtype=np.int64)
    return pset


# -----------------------------------------------------------------------------
# Demapper: squared magnitudes, normalization and column powers
# -----------------------------------------------------------------------------

def normalize(z_re, z_im, exponents, nl, norm, flagged):
    """z (..., 16, NL) as array B emits it, exponents (..., NL) the f_k of
    the token, flagged (...) the FLAG or ERR of the token. Returns the
    weights and every intermediate value of the demapper."""
    z_re = as_int(z_re)
    z_im = as_int(z_im)
    exponents = as_int(exponents)
    flagged = np.asarray(flagged, dtype=bool)
    power = np.sum(z_re * z_re + z_im * z_im, axis=-2)
    znorm = np.any(power < ZNORM_THRESHOLD, axis=-1) & ~flagged
    dead = flagged | znorm

    if norm == 0:
        gain, half, steps = rsqrt(np.maximum(power, 1))
        shift = half + 3
        total = None
    else:
        top = np.max(exponents, axis=-1, keepdims=True)
        spread = top - exponents
        total = np.sum(np.left_shift(power, 2 * spread), axis=-1)
        root, half, steps = rsqrt(np.maximum(total, 1))
        root_mantissa, root_shift = ROOT_TABLE[nl - 1]
        gain = rnd(root * root_mantissa, ROOT_FRAC)
        shift = half[..., None] + 3 - spread - root_shift
        gain = np.broadcast_to(gain[..., None], shift.shape)

    gain_m = gain[..., None, :]
    shift_m = shift[..., None, :]
    w_re = shl(z_re * gain_m, -shift_m)
    w_im = shl(z_im * gain_m, -shift_m)
    wsat = (is_sat(w_re, WEIGHT_BITS).sum(axis=(-1, -2)) + is_sat(w_im, WEIGHT_BITS).sum(axis=(-1, -2)))
    w_re = np.where(dead[..., None, None], 0, sat(w_re, WEIGHT_BITS))
    w_im = np.where(dead[..., None, None], 0, sat(w_im, WEIGHT_BITS))
    wsat = np.where(dead, 0, wsat)

    # column power in dB as m 2^(E-15), E = n - 2 f_k
    lead = msb(np.maximum(power, 1))
    mantissa = shl(power, 15 - lead)
    carry = mantissa >= 1 << 16
    mantissa = np.where(carry, 1 << 15, mantissa)
    lead = lead + carry
    column_db = np.vectorize(ldl.sinr_db)(mantissa, lead - 2 * exponents) if mantissa.size else mantissa
    column_db = np.where(dead[..., None], 0, column_db)

    return {"w_re": w_re, "w_im": w_im, "wsat": wsat, "znorm": znorm, "power": power, "total": total,
            "gain": gain, "shift": shift, "rsqrt": steps, "db_mantissa": mantissa, "db_exponent": lead - 2 * exponents,
            "col_db": column_db}


# -----------------------------------------------------------------------------
# One PRB
# -----------------------------------------------------------------------------

def channel_record(nl, chan_bytes):
    words = np.frombuffer(bytes(chan_bytes[:4]), dtype="<u4")
    n0_mant = int(words[0]) & 0xFFFF
    n0_exp = (int(words[0]) >> 16) & 0x1F
    values = np.frombuffer(bytes(chan_bytes[64:64 * (nl + 1)]), dtype="<i2").astype(np.int64)
    values = values.reshape(nl, 16, 2)
    return values[:, :, 0].T.copy(), values[:, :, 1].T.copy(), n0_mant, n0_exp


def precoder_task(nl, chan_bytes, norm, read_err):
    s_re, s_im, n0_mant, n0_exp = channel_record(nl, chan_bytes)
    t_re, _, tt_re, tt_im, n0t, bexp = arrays.gram(s_re, s_im, n0_mant, n0_exp)
    bexp = int(bexp)
    factor = ldl.ldl_task(nl, tt_re, tt_im, int(n0t))
    rsc = int(rhs_scale(t_re))
    rhs_re, rhs_im = right_hand_sides(s_re, s_im, rsc)

    pset = precoder_pset(nl, factor)
    z_re, z_im = arrays.array_b(pset, rhs_re, rhs_im)
    exponents = layer_exponents(nl, bexp, rsc, factor["emin"], factor["u"]) if not factor["flag"] else [0] * 8
    flagged = bool(factor["flag"]) or bool(read_err)
    stage = normalize(z_re, z_im, np.array(exponents[:nl]), nl, norm, flagged)

    col_db = np.zeros(8, dtype=np.int64)
    col_db[:nl] = stage["col_db"]
    power = np.zeros(8, dtype=np.int64)
    power[:nl] = stage["power"]
    znorm = bool(stage["znorm"])
    return {
        "w_re": stage["w_re"], "w_im": stage["w_im"], "col_db": col_db,
        "flag": flagged or znorm, "znorm": znorm, "wsat": int(stage["wsat"]), "bexp": bexp,
        "ldl_flag": bool(factor["flag"]), "rsc": rsc, "exp": exponents, "n0t": int(n0t),
        "rhs_re": rhs_re, "rhs_im": rhs_im, "z_re": z_re, "z_im": z_im, "power": power,
        "total": None if stage["total"] is None else int(stage["total"]),
        "gain": np.asarray(stage["gain"]), "shift": np.asarray(stage["shift"]), "rsqrt": stage["rsqrt"],
        "pset": pset, "factor": factor,
    }


# -----------------------------------------------------------------------------
# Batch of PRBs of one layer count, for the accuracy run
# -----------------------------------------------------------------------------

def precoder_batch(s_re, s_im, n0_mant, n0_exp):
    """z of a batch (count, 16, NL) with one N0, the exponents f_k and the
    LDL flags. Both normalizations start from these."""
    count, _, nl = s_re.shape
    t_re, _, tt_re, tt_im, n0t, bexp = arrays.gram(s_re, s_im, n0_mant, n0_exp)
    rsc = rhs_scale(t_re)
    rhs_re, rhs_im = right_hand_sides(s_re, s_im, rsc)
    fields = {name: np.zeros((count, nl, nl), dtype=np.int64) for name in ("l_re", "l_im", "tp_re", "tp_im")}
    for name in ("dm", "gm", "sh", "u"):
        fields[name] = np.zeros((count, nl), dtype=np.int64)
    exponents = np.zeros((count, nl), dtype=np.int64)
    flag = np.zeros(count, dtype=bool)
    for index in range(count):
        factor = ldl.ldl_task(nl, tt_re[index], tt_im[index], int(n0t[index]))
        pset = precoder_pset(nl, factor)
        for name in fields:
            fields[name][index] = pset[name]
        flag[index] = bool(factor["flag"])
        if not factor["flag"]:
            exponents[index] = layer_exponents(nl, bexp[index], rsc[index], factor["emin"], factor["u"])[:nl]
    z_re, z_im = arrays.array_b(fields, rhs_re, rhs_im)
    return {"z_re": z_re, "z_im": z_im, "exp": exponents, "flag": flag, "bexp": bexp, "rsc": rsc,
            "rhs_re": rhs_re, "rhs_im": rhs_im}


def weights_value(stage):
    return (stage["w_re"] + 1j * stage["w_im"]) / 2.0 ** WEIGHT_FRAC


def pack_record(s_re, s_im, n0_mant, n0_exp):
    """Channel record bytes of one PRB: N0 in beat 0, column l in beat 1 + l."""
    nl = s_re.shape[-1]
    record = bytearray(64 * (nl + 1))
    record[0:4] = (int(n0_mant) | int(n0_exp) << 16).to_bytes(4, "little")
    for layer in range(nl):
        pairs = np.stack([as_int(s_re)[:, layer], as_int(s_im)[:, layer]], axis=-1).astype("<i2")
        record[64 * (layer + 1):64 * (layer + 2)] = pairs.tobytes()
    return bytes(record)
