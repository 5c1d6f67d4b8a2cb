# =============================================================================
# irc.py : covariance program, Whiten and the IRC task chain
# =============================================================================

import numpy as np

import arrays
import ldl
from fixedpoint import as_int, rnd, shl, sat, usat, is_sat, msb

N_STREAMS = 16
LR_FRAC = 10
LR_BITS = 18
DATA_BITS = 18
X_BITS = 16
COLUMN_PEAK = 11
OUTPUT_PEAK = 12
V_GUARD = 1

# theta_R is a quarter of the factor program's threshold (2^-13 in W), so
# that four interferers at 25 dB stay unflagged. L_R's integer bits follow.
COV_THRESHOLD = ldl.PIVOT_THRESHOLD >> 2


# -----------------------------------------------------------------------------
# Reciprocal on arrays, the same operation as ldl.recip
# -----------------------------------------------------------------------------

RECIP_TABLE = np.array(ldl.RECIP_TABLE, dtype=np.int64)


def recip(value):
    value = as_int(value)
    exponent = msb(value)
    up = np.left_shift(value, np.maximum(17 - exponent, 0))
    down = np.right_shift(value, np.maximum(exponent - 17, 0))
    mantissa = np.where(exponent >= 17, down, up)
    seed = RECIP_TABLE[np.right_shift(mantissa, 11) & 63]
    error = rnd(np.left_shift(np.int64(1), 36) - mantissa * seed, 17)
    return usat(rnd(seed * error, 18), 18), exponent


def fits(value, width):
    return ~is_sat(value, width)


# -----------------------------------------------------------------------------
# Algorithm 1 on a batch of Hermitian W matrices
# -----------------------------------------------------------------------------

def factor(a_re, a_im, l_frac, threshold=ldl.PIVOT_THRESHOLD):
    """Steps of the LDL chapter, section 2.4, on (..., n, n) W matrices of
    which the lower triangle and the diagonal are used. l_frac is the
    fraction width of L as array B takes it. Returns d, r, e (..., n), l in
    W (..., n, n) and the flag."""
    a_re = as_int(a_re)
    a_im = as_int(a_im)
    n = a_re.shape[-1]
    shape = a_re.shape[:-2]
    w_frac = ldl.W_FRAC
    w_bits = ldl.W_BITS
    d = np.zeros(shape + (n,), dtype=np.int64)
    r = np.zeros_like(d)
    e = np.zeros_like(d)
    t_re = np.zeros_like(a_re)
    t_im = np.zeros_like(a_re)
    l_re = np.zeros_like(a_re)
    l_im = np.zeros_like(a_re)
    flag = np.zeros(shape, dtype=bool)

    for j in range(n):
        # pivot
        acc = np.left_shift(a_re[..., j, j], w_frac) - np.sum(
            t_re[..., j, :j] * l_re[..., j, :j] + t_im[..., j, :j] * l_im[..., j, :j], axis=-1)
        d[..., j] = sat(rnd(acc, w_frac), w_bits)
        flag |= d[..., j] < threshold
        r[..., j], e[..., j] = recip(np.maximum(d[..., j], threshold))
        if j == n - 1:
            break

        # column j below the pivot
        lj_re = l_re[..., j, None, :j]
        lj_im = l_im[..., j, None, :j]
        ti_re = t_re[..., j + 1:, :j]
        ti_im = t_im[..., j + 1:, :j]
        acc_re = np.left_shift(a_re[..., j + 1:, j], w_frac) - np.sum(ti_re * lj_re + ti_im * lj_im, axis=-1)
        acc_im = np.left_shift(a_im[..., j + 1:, j], w_frac) - np.sum(ti_im * lj_re - ti_re * lj_im, axis=-1)
        acc_re = rnd(acc_re, w_frac)
        acc_im = rnd(acc_im, w_frac)
        flag |= np.any(~(fits(acc_re, w_bits) & fits(acc_im, w_bits)), axis=-1)
        t_re[..., j + 1:, j] = sat(acc_re, w_bits)
        t_im[..., j + 1:, j] = sat(acc_im, w_bits)
        shift = (18 + e[..., j] - w_frac)[..., None]
        r_j = r[..., j, None]
        l_re[..., j + 1:, j] = sat(rnd(t_re[..., j + 1:, j] * r_j, shift), w_bits)
        l_im[..., j + 1:, j] = sat(rnd(t_im[..., j + 1:, j] * r_j, shift), w_bits)
        out_shift = w_frac - l_frac
        flag |= np.any(~(fits(rnd(l_re[..., j + 1:, j], out_shift), LR_BITS) &
                         fits(rnd(l_im[..., j + 1:, j], out_shift), LR_BITS)), axis=-1)
    return d, r, e, l_re, l_im, flag


# -----------------------------------------------------------------------------
# Covariance program
# -----------------------------------------------------------------------------

def full_r(r_re, r_im):
    """Hermitian R from its upper triangle (..., 16, 16), diagonal real."""
    n = r_re.shape[-1]
    upper = np.triu(np.ones((n, n), dtype=bool), 1)
    diagonal = np.eye(n, dtype=bool)
    f_re = np.where(upper, r_re, np.swapaxes(r_re, -1, -2))
    f_im = np.where(upper, r_im, -np.swapaxes(r_im, -1, -2))
    f_im = np.where(diagonal, 0, f_im)
    return as_int(f_re), as_int(f_im)


def covariance(r_re, r_im, r_exp):
    """Whitening set of a batch of R records. r_re, r_im (..., 16, 16) hold
    the record's upper triangle (the rest is ignored), r_exp (...) is e_R.
    Returns a dict of lr_re, lr_im (..., 16, 16, strictly lower), dm
    (..., 16), kx, xsh, flag (...) and the intermediate terms."""
    f_re, f_im = full_r(as_int(r_re), as_int(r_im))
    r_exp = as_int(r_exp)
    diag_max = np.max(np.diagonal(f_re, axis1=-2, axis2=-1), axis=-1)
    flag = diag_max <= 0
    s_r = np.where(flag, 0, msb(np.maximum(diag_max, 1)))

    # into W
    shift = (ldl.W_FRAC - s_r)[..., None, None]
    a_re = np.left_shift(f_re, shift)
    a_im = np.left_shift(f_im, shift)
    flag |= np.any(~(fits(a_re, ldl.W_BITS) & fits(a_im, ldl.W_BITS)), axis=(-1, -2))
    a_re = sat(a_re, ldl.W_BITS)
    a_im = sat(a_im, ldl.W_BITS)

    d, r, e, l_re, l_im, factor_flag = factor(a_re, a_im, LR_FRAC, COV_THRESHOLD)
    flag |= factor_flag

    # whitening words
    lower = np.tril(np.ones((N_STREAMS, N_STREAMS), dtype=bool), -1)
    lr_re = np.where(lower, sat(rnd(l_re, ldl.W_FRAC - LR_FRAC), LR_BITS), 0)
    lr_im = np.where(lower, sat(rnd(l_im, ldl.W_FRAC - LR_FRAC), LR_BITS), 0)
    emin = np.min(e, axis=-1)
    dm = rnd(r, e - emin[..., None])
    exp_d = ldl.W_FRAC - emin
    k = s_r + r_exp - exp_d
    kx = np.maximum(k, 0)
    xsh = V_GUARD + np.maximum(-k, 0)

    # a flagged set is zero apart from its flag
    keep = ~flag
    return {"lr_re": np.where(keep[..., None, None], lr_re, 0), "lr_im": np.where(keep[..., None, None], lr_im, 0),
            "dm": np.where(keep[..., None], dm, 0), "kx": np.where(keep, kx, 0), "xsh": np.where(keep, xsh, 0),
            "flag": flag, "d": d, "e": e, "s_r": s_r, "exp_d": exp_d}


# -----------------------------------------------------------------------------
# Whiten on array B
# -----------------------------------------------------------------------------

def column_exponent(peak):
    """hs_k from the largest component magnitude of a column, -4 to 11.
    COLUMN_PEAK = 0 turns the column exponents off."""
    if COLUMN_PEAK == 0:
        return np.zeros_like(as_int(peak))
    top = msb(np.maximum(as_int(peak), 1))

    # A peak one bit above the target keeps its scale, so that a channel
    # without a component of 2^13 gives the results of an exponent of 0 to 11.
    return np.where(top == COLUMN_PEAK + 1, 0, COLUMN_PEAK - top)


def whiten(wset, h_re, h_im):
    """X~, T~_w, N0~_w, s_w, the unit exponent k_x - ex and the Whiten
    saturation count of a batch of segments. h_re, h_im (..., 16, NL) with
    the leading dimensions of the set. Returns a dict."""
    h_re = as_int(h_re)
    h_im = as_int(h_im)
    lr_re = as_int(wset["lr_re"])[..., None]
    lr_im = as_int(wset["lr_im"])[..., None]

    count = np.zeros(h_re.shape[:-2], dtype=np.int64)

    # column exponents bring the peak of each column of H to bit 11 or 12
    peak = np.maximum(np.max(np.abs(h_re), axis=-2), np.max(np.abs(h_im), axis=-2))
    column_exp = column_exponent(peak)[..., None, :]

    def saturate(value):
        count[...] += is_sat(value, DATA_BITS).astype(np.int64).sum(axis=-1)
        return sat(value, DATA_BITS)

    # forward substitution
    w_re = np.zeros_like(h_re)
    w_im = np.zeros_like(h_im)
    for i in range(N_STREAMS):
        p_re, p_im = arrays.cmul(lr_re[..., i, :i, :], lr_im[..., i, :i, :], w_re[..., :i, :], w_im[..., :i, :])
        acc_re = np.left_shift(h_re[..., i, :], LR_FRAC + column_exp[..., 0, :]) - np.sum(p_re, axis=-2)
        acc_im = np.left_shift(h_im[..., i, :], LR_FRAC + column_exp[..., 0, :]) - np.sum(p_im, axis=-2)
        w_re[..., i, :] = saturate(rnd(acc_re, LR_FRAC))
        w_im[..., i, :] = saturate(rnd(acc_im, LR_FRAC))

    # scaling
    dm = as_int(wset["dm"])[..., None]
    v_re = rnd(dm * w_re, 18 - V_GUARD)
    v_im = rnd(dm * w_im, 18 - V_GUARD)
    count += (is_sat(v_re, DATA_BITS).astype(np.int64).sum(axis=(-1, -2)) +
              is_sat(v_im, DATA_BITS).astype(np.int64).sum(axis=(-1, -2)))
    v_re = sat(v_re, DATA_BITS)
    v_im = sat(v_im, DATA_BITS)

    # back substitution
    z_re = np.zeros_like(v_re)
    z_im = np.zeros_like(v_im)
    last = N_STREAMS - 1
    z_re[..., last, :] = v_re[..., last, :]
    z_im[..., last, :] = v_im[..., last, :]
    for i in range(last - 1, -1, -1):
        p_re, p_im = arrays.cmul_conj(lr_re[..., i + 1:, i, :], lr_im[..., i + 1:, i, :],
                                      z_re[..., i + 1:, :], z_im[..., i + 1:, :])
        acc_re = np.left_shift(v_re[..., i, :], LR_FRAC) - np.sum(p_re, axis=-2)
        acc_im = np.left_shift(v_im[..., i, :], LR_FRAC) - np.sum(p_im, axis=-2)
        z_re[..., i, :] = saturate(rnd(acc_re, LR_FRAC))
        z_im[..., i, :] = saturate(rnd(acc_im, LR_FRAC))

    # X~ and the unit noise drop by a bit for each bit of the channel's peak
    # above bit 12, because 2^k_x R^-1 H reaches up to about three times the
    # peak of H and X~ has only H's 16 bits. The unit stays an integer.
    kx = as_int(wset["kx"])
    output_exp = np.minimum(np.maximum(msb(np.maximum(np.max(peak, axis=-1), 1)) - OUTPUT_PEAK, 0), kx)
    kx = kx - output_exp

    # output words, a left shift where the shift is negative
    xsh = (as_int(wset["xsh"]) + output_exp)[..., None, None] + column_exp
    x_re = shl(z_re, -xsh)
    x_im = shl(z_im, -xsh)
    count += (is_sat(x_re, X_BITS).astype(np.int64).sum(axis=(-1, -2)) +
              is_sat(x_im, X_BITS).astype(np.int64).sum(axis=(-1, -2)))
    x_re = sat(x_re, X_BITS)
    x_im = sat(x_im, X_BITS)

    # whitened Gram, exponent and normalization
    t_re = np.einsum("...ni,...nj->...ij", h_re, x_re) + np.einsum("...ni,...nj->...ij", h_im, x_im)
    t_im = np.einsum("...ni,...nj->...ij", h_re, x_im) - np.einsum("...ni,...nj->...ij", h_im, x_re)
    nl = h_re.shape[-1]
    upper = np.triu(np.ones((nl, nl), dtype=bool))
    t_re = np.where(upper, t_re, 0)
    t_im = np.where(upper & ~np.eye(nl, dtype=bool), t_im, 0)
    unit = np.left_shift(np.int64(1), kx)
    g = np.maximum(np.max(np.diagonal(t_re, axis1=-2, axis2=-1), axis=-1), unit)
    s = msb(g)
    shift = (arrays.T_FRAC - s)[..., None, None]
    return {"x_re": x_re, "x_im": x_im, "xsat": count, "t_re": t_re, "t_im": t_im,
            "tt_re": sat(shl(t_re, shift), arrays.T_BITS), "tt_im": sat(shl(t_im, shift), arrays.T_BITS),
            "n0t": usat(shl(unit, arrays.T_FRAC - s), arrays.T_BITS), "s": s, "kx": kx, "ex": output_exp,
            "hs": column_exp[..., 0, :], "z_re": z_re, "z_im": z_im, "flag": as_int(wset["flag"]).astype(bool)}


# -----------------------------------------------------------------------------
# Factor program of an IRC task
# -----------------------------------------------------------------------------

def factor_task(nl, tt_re, tt_im, n0t, variance, cov_flag):
    """The factor program on T~_w and N0~_w. A covariance flag replaces
    its outputs with those of a flagged segment."""
    result = ldl.ldl_task(nl, tt_re, tt_im, n0t, variance)
    result["cov_flag"] = int(bool(cov_flag))
    if cov_flag:
        result["flag"] = 1
        result["sinrm"] = [0] * 8
        result["sinre"] = [0] * 8
        result["db"] = [0] * 8
        result["pset"] = {name: [[0] * nl for _ in range(nl)] for name in ("l_re", "l_im", "tp_re", "tp_im")}
        result["pset"].update({name: [0] * nl for name in ("dm", "gm", "sh", "u")})
    return result


# -----------------------------------------------------------------------------
# Segments of an IRC task
# -----------------------------------------------------------------------------

def first_pass(h_re, h_im, r_re, r_im, r_exp, y_re=None, y_im=None):
    """Covariance program, Whiten and G y~ of one segment or a batch. y
    (..., NRE, 16) may be None. Returns the whitening set, the Whiten
    outputs and, with y, b~ and its saturation count (the X~ saturations
    included)."""
    wset = covariance(r_re, r_im, r_exp)
    white = whiten(wset, h_re, h_im)
    out = {"wset": wset, "white": white, "b_re": None, "b_im": None, "fsat": white["xsat"]}
    if y_re is not None:
        b_re, b_im, count = arrays.matched_filter(white["x_re"], white["x_im"], y_re, y_im, white["s"])
        out.update({"b_re": b_re, "b_im": b_im, "fsat": count + white["xsat"]})
    return out
