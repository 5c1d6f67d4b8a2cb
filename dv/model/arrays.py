# =============================================================================
# arrays.py : array A (Gram, matched filter) and array B (substitution)
# =============================================================================

import numpy as np

from fixedpoint import as_int, rnd, shl, sat, usat, is_sat, msb

T_BITS = 24
T_FRAC = 22
HHY_BITS = 16
HHY_FRAC = 12
B_BITS = 18
X_BITS = 16
L_FRAC = 12
V_GUARD = 1


# -----------------------------------------------------------------------------
# Complex products on (real, imag) integer pairs
# -----------------------------------------------------------------------------

def cmul(ar, ai, br, bi):
    return ar * br - ai * bi, ar * bi + ai * br


def cmul_conj(ar, ai, br, bi):
    # conj(a) b
    return ar * br + ai * bi, ar * bi - ai * br


# -----------------------------------------------------------------------------
# Array A
# -----------------------------------------------------------------------------

def gram(h_re, h_im, n0_mant, n0_exp):
    """Exact and normalized Gram matrix of a channel record.

    h_re, h_im have shape (..., 16, NL). Returns the exact T (full matrix,
    (..., NL, NL)), T~ with every entry normalized, N0~ and the block
    exponent s. Only the upper triangle of T~ is sent, the lower one is
    its conjugate and is returned for convenience."""
    h_re = as_int(h_re)
    h_im = as_int(h_im)
    t_re = np.einsum("...ni,...nj->...ij", h_re, h_re) + np.einsum("...ni,...nj->...ij", h_im, h_im)
    t_im = np.einsum("...ni,...nj->...ij", h_re, h_im) - np.einsum("...ni,...nj->...ij", h_im, h_re)

    n0 = np.left_shift(as_int(n0_mant), as_int(n0_exp))
    diag_max = np.max(np.diagonal(t_re, axis1=-2, axis2=-1), axis=-1)
    g = np.maximum(diag_max, n0)
    s = np.where(g > 0, msb(g), 0)

    shift = (T_FRAC - s)[..., None, None]
    tt_re = sat(shl(t_re, shift), T_BITS)
    tt_im = sat(shl(t_im, shift), T_BITS)
    n0t = usat(shl(n0, T_FRAC - s), T_BITS)
    return t_re, t_im, tt_re, tt_im, n0t, s


def matched_filter(h_re, h_im, y_re, y_im, s):
    """H^H y~ per RE. y has shape (..., NRE, 16). Returns b~ (..., NRE, NL)
    and the saturation count per leading index (per component)."""
    b_re = np.einsum("...nk,...rn->...rk", as_int(h_re), as_int(y_re)) + \
        np.einsum("...nk,...rn->...rk", as_int(h_im), as_int(y_im))
    b_im = np.einsum("...nk,...rn->...rk", as_int(h_re), as_int(y_im)) - \
        np.einsum("...nk,...rn->...rk", as_int(h_im), as_int(y_re))
    shift = (HHY_FRAC - as_int(s))[..., None, None]
    b_re = shl(b_re, shift)
    b_im = shl(b_im, shift)
    count = (is_sat(b_re, HHY_BITS).astype(np.int64).sum(axis=(-1, -2)) +
             is_sat(b_im, HHY_BITS).astype(np.int64).sum(axis=(-1, -2)))
    return sat(b_re, HHY_BITS), sat(b_im, HHY_BITS), count


# -----------------------------------------------------------------------------
# Array B
# -----------------------------------------------------------------------------

def full_t(tp_re, tp_im):
    """Hermitian T from the upper triangle of a parameter set."""
    nl = tp_re.shape[-1]
    upper = np.triu(np.ones((nl, nl), dtype=bool))
    f_re = np.where(upper, tp_re, np.swapaxes(tp_re, -1, -2))
    f_im = np.where(upper, tp_im, -np.swapaxes(tp_im, -1, -2))
    return f_re, f_im


def array_b(pset, b_re, b_im, mu_re=None, mu_im=None):
    """x of every RE of a task.

    pset is a dict of the parameter set fields for NL layers: l_re, l_im
    (..., NL, NL) with L_ij in the strict lower triangle, dm, gm, sh, u (...,
    NL) and tp_re, tp_im (..., NL, NL) in the upper triangle. b and mu have
    shape (..., NRE, NL), the leading dimensions matching those of the set.
    mu None selects the first pass."""
    b_re = as_int(b_re)
    b_im = as_int(b_im)
    nl = b_re.shape[-1]
    feedback = mu_re is not None
    layer_exp = as_int(pset["u"])[..., None, :]

    # right-hand side
    if feedback:
        mu_re = as_int(mu_re)
        mu_im = as_int(mu_im)
        f_re, f_im = full_t(as_int(pset["tp_re"]), as_int(pset["tp_im"]))
        f_re = f_re[..., None, :, :]
        f_im = f_im[..., None, :, :]
        tm_re = np.sum(f_re * mu_re[..., None, :] - f_im * mu_im[..., None, :], axis=-1)
        tm_im = np.sum(f_re * mu_im[..., None, :] + f_im * mu_re[..., None, :], axis=-1)
        c_re = sat(rnd(np.left_shift(b_re, 17) - tm_re, 15 - layer_exp), B_BITS)
        c_im = sat(rnd(np.left_shift(b_im, 17) - tm_im, 15 - layer_exp), B_BITS)
    else:
        mu_re = np.zeros_like(b_re)
        mu_im = np.zeros_like(b_im)
        c_re = sat(shl(b_re, 2 + layer_exp), B_BITS)
        c_im = sat(shl(b_im, 2 + layer_exp), B_BITS)

    l_re = as_int(pset["l_re"])[..., None, :, :]
    l_im = as_int(pset["l_im"])[..., None, :, :]

    # forward substitution
    w_re = np.zeros_like(c_re)
    w_im = np.zeros_like(c_im)
    for i in range(nl):
        acc_re = np.left_shift(c_re[..., i], L_FRAC)
        acc_im = np.left_shift(c_im[..., i], L_FRAC)
        for j in range(i):
            p_re, p_im = cmul(l_re[..., i, j], l_im[..., i, j], w_re[..., j], w_im[..., j])
            acc_re = acc_re - p_re
            acc_im = acc_im - p_im
        if i == 0:
            w_re[..., 0] = c_re[..., 0]
            w_im[..., 0] = c_im[..., 0]
        else:
            w_re[..., i] = sat(rnd(acc_re, L_FRAC), B_BITS)
            w_im[..., i] = sat(rnd(acc_im, L_FRAC), B_BITS)

    # scaling
    dm = as_int(pset["dm"])[..., None, :]
    v_re = sat(rnd(dm * w_re, 18 - V_GUARD), B_BITS)
    v_im = sat(rnd(dm * w_im, 18 - V_GUARD), B_BITS)

    # back substitution
    z_re = np.zeros_like(v_re)
    z_im = np.zeros_like(v_im)
    for i in range(nl - 1, -1, -1):
        if i == nl - 1:
            z_re[..., i] = v_re[..., i]
            z_im[..., i] = v_im[..., i]
            continue
        acc_re = np.left_shift(v_re[..., i], L_FRAC)
        acc_im = np.left_shift(v_im[..., i], L_FRAC)
        for j in range(i + 1, nl):
            p_re, p_im = cmul_conj(l_re[..., j, i], l_im[..., j, i], z_re[..., j], z_im[..., j])
            acc_re = acc_re - p_re
            acc_im = acc_im - p_im
        z_re[..., i] = sat(rnd(acc_re, L_FRAC), B_BITS)
        z_im[..., i] = sat(rnd(acc_im, L_FRAC), B_BITS)

    # bias correction
    gm = as_int(pset["gm"])[..., None, :]
    sh = as_int(pset["sh"])[..., None, :]
    x_re = sat(mu_re + rnd(gm * z_re, sh), X_BITS)
    x_im = sat(mu_im + rnd(gm * z_im, sh), X_BITS)
    return x_re, x_im
