# =============================================================================
# double_model.py : floating-point SISO MMSE detector
# =============================================================================

import numpy as np
import scipy.linalg

ENERGY = {2: 2.0, 4: 10.0, 6: 42.0, 8: 170.0}


# -----------------------------------------------------------------------------
# Gray PAM axis of TS 38.211 section 5.1
# -----------------------------------------------------------------------------

def axis_levels(k_bits):
    """Levels and bits of every axis bit combination, index = sum c_j 2^j."""
    combos = np.arange(1 << k_bits)
    bits = (combos[:, None] >> np.arange(k_bits)) & 1
    signs = 1 - 2 * bits
    inner = np.ones(1 << k_bits)
    for depth in range(k_bits - 1, 0, -1):
        inner = 2.0 ** (k_bits - depth) - signs[:, depth] * inner
    return signs[:, 0] * inner, bits


# -----------------------------------------------------------------------------
# Priors to mean symbols and variances
# -----------------------------------------------------------------------------

def axis_moments(prior, k_bits):
    """E[l] and E[l^2] of one axis from its bit priors (..., K), natural
    log units, positive for bit 0. The bits are independent, so the nested
    level form of the standard factorizes bit by bit."""
    soft = np.tanh(prior / 2)
    mean = np.ones(prior.shape[:-1])
    square = np.ones(prior.shape[:-1])
    for k in range(k_bits - 1, 0, -1):
        step = 2.0 ** (k_bits - k)
        mean, square = step - soft[..., k] * mean, step * step - 2 * step * soft[..., k] * mean + square
    return soft[..., 0] * mean, square


def soft_symbols(prior, qm):
    """Mean symbol and variance (unit symbol energy) from the priors of one
    layer (..., qm) in LLR buffer order."""
    k_bits = qm // 2
    mean_i, square_i = axis_moments(prior[..., 0::2], k_bits)
    mean_q, square_q = axis_moments(prior[..., 1::2], k_bits)
    scale = np.sqrt(ENERGY[qm])
    mean = (mean_i + 1j * mean_q) / scale
    variance = (square_i - mean_i ** 2 + square_q - mean_q ** 2) / ENERGY[qm]
    return mean, variance


# -----------------------------------------------------------------------------
# Detector
# -----------------------------------------------------------------------------

def detect(h, y, n0, mu=None, variance=None):
    """Batch of segments. h (..., 16, NL), y (..., NRE, 16), n0 (...),
    mu (..., NRE, NL) and variance (..., NL) on the feedback pass. Returns
    the bias-corrected x, beta and the SINR of x per layer."""
    nl = h.shape[-1]
    n0 = np.asarray(n0, dtype=float)[..., None]
    t = np.swapaxes(h.conj(), -1, -2) @ h
    if variance is None:
        variance = np.ones(h.shape[:-2] + (nl,))
    prior_term = n0 / variance
    a = t + prior_term[..., None] * np.eye(nl)
    rhs = y @ h.conj()
    if mu is not None:
        rhs = rhs - mu @ np.swapaxes(t, -1, -2)
    z = np.swapaxes(scipy.linalg.solve(a, np.swapaxes(rhs, -1, -2), assume_a="her"), -1, -2)
    a_inv_diag = np.real(np.diagonal(scipy.linalg.solve(a, np.broadcast_to(np.eye(nl), a.shape),
                                                        assume_a="her"), axis1=-2, axis2=-1))
    beta = 1 - prior_term * a_inv_diag
    sinr = beta / (n0 * a_inv_diag)
    x = z / beta[..., None, :]
    if mu is not None:
        x = x + mu
    return x, beta, sinr


# -----------------------------------------------------------------------------
# Max-log demapper
# -----------------------------------------------------------------------------

def maxlog_axis(component, sinr, k_bits, scale, prior=None):
    levels, bits = axis_levels(k_bits)
    metric = -np.asarray(sinr)[..., None] * (component[..., None] - levels / scale) ** 2
    if prior is not None:
        metric = metric + 0.5 * prior @ (1 - 2 * bits).T
    llr = bit_max_difference(metric, k_bits)
    if prior is not None:
        llr = llr - prior
    return llr


def bit_max_difference(metric, k_bits):
    """Per bit j, the max of the metric over combinations with c_j = 0
    minus that with c_j = 1. The combination index is sum c_j 2^j."""
    shape = metric.shape[:-1]
    out = []
    for j in range(k_bits):
        split = metric.reshape(shape + (1 << (k_bits - 1 - j), 2, 1 << j))
        out.append(split[..., 0, :].max(axis=(-1, -2)) - split[..., 1, :].max(axis=(-1, -2)))
    return np.stack(out, axis=-1)


def maxlog(x, sinr, qm, prior=None):
    """Bit LLRs (..., qm) of estimates x with error variance 1 / sinr. With
    prior, the extrinsic LLR is returned."""
    k_bits = qm // 2
    scale = np.sqrt(ENERGY[qm])
    prior_i = None if prior is None else prior[..., 0::2]
    prior_q = None if prior is None else prior[..., 1::2]
    out = np.zeros(np.shape(x) + (qm,))
    out[..., 0::2] = maxlog_axis(np.real(x), sinr, k_bits, scale, prior_i)
    out[..., 1::2] = maxlog_axis(np.imag(x), sinr, k_bits, scale, prior_q)
    return out


# -----------------------------------------------------------------------------
# Interference rejection combining
# -----------------------------------------------------------------------------

def detect_irc(h, y, r, mu=None, variance=None):
    """detect with the noise covariance r (..., 16, 16) in place of N0 I.
    The segment is solved in the domain whitened by the Cholesky factor
    of r, where the noise is unit."""
    factor = np.linalg.cholesky(r)
    h_w = np.stack([scipy.linalg.solve_triangular(c, b, lower=True) for c, b in
                    zip(factor.reshape((-1,) + factor.shape[-2:]), h.reshape((-1,) + h.shape[-2:]))])
    y_w = np.stack([scipy.linalg.solve_triangular(c, b.T, lower=True).T for c, b in
                    zip(factor.reshape((-1,) + factor.shape[-2:]), y.reshape((-1,) + y.shape[-2:]))])
    h_w = h_w.reshape(h.shape)
    y_w = y_w.reshape(y.shape)
    return detect(h_w, y_w, np.ones(h.shape[:-2]), mu, variance)


# -----------------------------------------------------------------------------
# Downlink RZF precoder
# -----------------------------------------------------------------------------

def rzf(s, lam):
    """Unnormalized RZF weights conj(S A^-1), A = S^H S + lam I, of a batch
    of channels s (..., 16, NL)."""
    nl = s.shape[-1]
    lam = np.asarray(lam, dtype=float)[..., None, None]
    a = np.swapaxes(s.conj(), -1, -2) @ s + lam * np.eye(nl)
    # S A^-1 = (A^-1 S^H)^H, A Hermitian
    solved = np.linalg.solve(a, np.swapaxes(s.conj(), -1, -2))
    return np.swapaxes(solved, -1, -2)


def normalize_weights(w, norm):
    """Every column to unit norm (norm 0) or the whole matrix to a squared
    norm of NL (norm 1)."""
    nl = w.shape[-1]
    column = np.sum(np.abs(w) ** 2, axis=-2, keepdims=True)
    if norm == 0:
        return w / np.sqrt(column)
    return w * np.sqrt(nl / np.sum(column, axis=(-1, -2), keepdims=True))


def downlink_sinr(s, w, noise):
    """SINR of every layer with transmit weights w (..., 16, NL), user k
    receiving s_k^T w x + n_k with noise variance noise."""
    gain = np.abs(np.swapaxes(s, -1, -2) @ w) ** 2
    signal = np.diagonal(gain, axis1=-2, axis2=-1)
    interference = np.sum(gain, axis=-1) - signal
    return signal / (interference + np.asarray(noise, dtype=float)[..., None])
