# =============================================================================
# softbits.py : demapper and soft-symbol mapper arithmetic
# =============================================================================

import math

import numpy as np

from fixedpoint import as_int, rnd

AMPLITUDE = {2: 46341, 4: 20724, 6: 10112, 8: 5026}
AMPLITUDE_SQ = {2: 524288, 4: 104858, 6: 24966, 8: 6168}
ENERGY = {2: 2, 4: 10, 6: 42, 8: 170}
EC_MAX = 12
MANTISSA_CAP = (1 << 16) - 1
G_SHIFT = 23
P_SHIFT = 18
PRIOR_WEIGHT = 512
OUT_SHIFT = 10
LLR_MAX = 127


# -----------------------------------------------------------------------------
# Gray PAM of one axis
# -----------------------------------------------------------------------------

def axis_levels(k_bits):
    """Level and bit signs of every combination c, index = sum c_j 2^j."""
    combos = np.arange(1 << k_bits)
    bits = (combos[:, None] >> np.arange(k_bits)) & 1
    signs = 1 - 2 * bits
    inner = np.ones(1 << k_bits, dtype=np.int64)
    for depth in range(k_bits - 1, 0, -1):
        inner = (1 << (k_bits - depth)) - signs[:, depth] * inner
    return signs[:, 0] * inner, signs, bits


def split_axes(values, qm):
    """Bytes of one layer symbol (..., qm) to in-phase and quadrature axis
    bytes (..., qm / 2) each."""
    return values[..., 0::2], values[..., 1::2]


def join_axes(in_phase, quadrature):
    shape = in_phase.shape[:-1] + (2 * in_phase.shape[-1],)
    out = np.zeros(shape, dtype=np.int64)
    out[..., 0::2] = in_phase
    out[..., 1::2] = quadrature
    return out


# -----------------------------------------------------------------------------
# Demapper
# -----------------------------------------------------------------------------

def layer_terms(mantissa, exponent, qm):
    exponent = as_int(exponent)
    mantissa = np.where((exponent > EC_MAX) & (as_int(mantissa) != 0), MANTISSA_CAP, as_int(mantissa))
    ec = np.minimum(exponent, EC_MAX)
    a = rnd(mantissa * AMPLITUDE[qm], 14)
    g = rnd(mantissa * AMPLITUDE_SQ[qm], np.minimum(G_SHIFT - ec, 62))
    return a, g, ec


def bit_max_difference(metric, k_bits):
    """Per bit j, the max of the metric over combinations with c_j = 0
    minus that with c_j = 1. The combination index is sum c_j 2^j."""
    shape = metric.shape[:-1]
    out = []
    for j in range(k_bits):
        split = metric.reshape(shape + (1 << (k_bits - 1 - j), 2, 1 << j))
        out.append(split[..., 0, :].max(axis=(-1, -2)) - split[..., 1, :].max(axis=(-1, -2)))
    return np.stack(out, axis=-1)


def demap_axis(component, a, g, ec, prior, k_bits):
    """LLRs of one axis (..., K) and the saturation flags. component is
    the s2.13 value, a, g, ec broadcast against it, prior (..., K) the
    signed prior bytes."""
    levels, signs, bits = axis_levels(k_bits)
    p = rnd(as_int(a) * as_int(component), np.minimum(P_SHIFT - as_int(ec), 62))
    prior = as_int(prior)
    metric = (2 * levels * p[..., None] - levels ** 2 * as_int(g)[..., None] +
              PRIOR_WEIGHT * np.einsum("...j,cj->...c", prior, signs))
    posterior = bit_max_difference(metric, k_bits)
    rounded = rnd(posterior - 2 * PRIOR_WEIGHT * prior, OUT_SHIFT)
    saturated = np.abs(rounded) > LLR_MAX
    return np.clip(rounded, -LLR_MAX, LLR_MAX), saturated


def demap_layer(x_re, x_im, mantissa, exponent, qm, prior=None):
    """LLR bytes (..., qm) of one layer and the per-element saturation
    count. prior (..., qm) in LLR buffer order or None."""
    k_bits = qm // 2
    if prior is None:
        prior = np.zeros(np.shape(x_re) + (qm,), dtype=np.int64)
    prior_i, prior_q = split_axes(as_int(prior), qm)
    a, g, ec = layer_terms(mantissa, exponent, qm)
    llr_i, sat_i = demap_axis(x_re, a, g, ec, prior_i, k_bits)
    llr_q, sat_q = demap_axis(x_im, a, g, ec, prior_q, k_bits)
    count = sat_i.sum(axis=-1) + sat_q.sum(axis=-1)
    return join_axes(llr_i, llr_q), count


# -----------------------------------------------------------------------------
# Soft-symbol mapper
# -----------------------------------------------------------------------------

def _tanh_entry(value):
    return min(int(math.floor(2 ** 15 * math.tanh(value / 8) + 0.5)), 32767)


TANH_TABLE = np.array([_tanh_entry(p) for p in range(128)], dtype=np.int64)


def soft_bit(prior):
    prior = as_int(prior)
    magnitude = TANH_TABLE[np.minimum(np.abs(prior), 127)]
    value = np.where(prior < 0, -magnitude, magnitude)
    return np.where(prior == -128, -32767, value)


def level_moments(tau, k_bits):
    """Mean level m (s4.15) and E[l^2] w (u8.15) of one axis from the soft
    bits tau (..., K)."""
    tau = as_int(tau)
    if k_bits == 1:
        r = np.full(tau.shape[:-1], 1 << 15, dtype=np.int64)
        w = r.copy()
    else:
        r = (1 << 16) - tau[..., k_bits - 1]
        w = 5 * (1 << 15) - 4 * tau[..., k_bits - 1]
        for k in range(k_bits - 2, 0, -1):
            q = rnd(tau[..., k] * r, 15)
            step = 1 << (k_bits - k)
            r, w = step * (1 << 15) - q, step * step * (1 << 15) - 2 * step * q + w
    m = rnd(tau[..., 0] * r, 15)
    return m, w


def mean_symbol(prior, qm):
    """mu of one layer (s2.13 components) and the axis variances v_I + v_Q
    (u8.15) from its prior bytes (..., qm)."""
    k_bits = qm // 2
    prior_i, prior_q = split_axes(as_int(prior), qm)
    m_i, w_i = level_moments(soft_bit(prior_i), k_bits)
    m_q, w_q = level_moments(soft_bit(prior_q), k_bits)
    mu_re = rnd(m_i * AMPLITUDE[qm], 18)
    mu_im = rnd(m_q * AMPLITUDE[qm], 18)
    v = np.maximum(w_i - rnd(m_i * m_i, 15), 0) + np.maximum(w_q - rnd(m_q * m_q, 15), 0)
    return mu_re, mu_im, v


def mean_constant(qm, nsym):
    d = 12 * nsym * ENERGY[qm]
    x = 17 + (d - 1).bit_length()
    return (2 ** (x + 1) + d) // (2 * d), x


def segment_variance(v_sum, qm, nsym, floor):
    """Floored u2.14 variance of a layer from its task sum of v_I + v_Q."""
    cm, x = mean_constant(qm, nsym)
    value = rnd(rnd(as_int(v_sum), 7) * cm, x - 6)
    return np.maximum(np.minimum(value, 65535), floor)
