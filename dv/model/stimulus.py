# =============================================================================
# stimulus.py : constellations, Rayleigh channels and received samples
# =============================================================================

import numpy as np

import softbits

H_RMS = 2.0 ** 11
SAMPLE_MAX = 32767


# -----------------------------------------------------------------------------
# Constellations of TS 38.211 section 5.1, index = sum of b(i) 2^i
# -----------------------------------------------------------------------------

def constellation(qm):
    """Points of a modulation of qm bits in index order, unit mean energy."""
    index = np.arange(1 << qm)
    bits = (index[:, None] >> np.arange(qm)[None, :]) & 1
    half = qm // 2
    levels_i = np.zeros(1 << qm)
    levels_q = np.zeros(1 << qm)
    for axis, out in ((0, levels_i), (1, levels_q)):
        axis_bits = bits[:, axis::2]
        inner = np.ones(1 << qm)
        for depth in range(half - 1, 0, -1):
            inner = 2.0 ** (half - depth) - (1 - 2 * axis_bits[:, depth]) * inner
        out[:] = (1 - 2 * axis_bits[:, 0]) * inner
    points = levels_i + 1j * levels_q
    return points / np.sqrt(np.mean(np.abs(points) ** 2))


def symbol_bits(index, qm):
    return (np.asarray(index)[..., None] >> np.arange(qm)) & 1


# -----------------------------------------------------------------------------
# Channels
# -----------------------------------------------------------------------------

def rayleigh(rng, shape, nl, spread_db):
    """Complex Gaussian channel (..., 16, nl) with a random gain per layer
    drawn within spread_db, scaled to H_RMS rms over the layers."""
    h = (rng.standard_normal(shape + (16, nl)) + 1j * rng.standard_normal(shape + (16, nl))) / np.sqrt(2)
    gain_db = rng.uniform(-spread_db / 2, spread_db / 2, size=shape + (1, nl))
    gain = 10.0 ** (gain_db / 20)
    gain = gain / np.sqrt(np.mean(gain ** 2, axis=-1, keepdims=True))
    return h * gain * H_RMS


def layer_gains(gains_db):
    """Linear layer gains from gains in dB, scaled to a mean power of one."""
    gain = 10.0 ** (np.asarray(gains_db, dtype=float) / 20)
    return gain / np.sqrt(np.mean(gain ** 2))


def quantize(values):
    re = np.clip(np.round(np.real(values)), -SAMPLE_MAX - 1, SAMPLE_MAX).astype(np.int64)
    im = np.clip(np.round(np.imag(values)), -SAMPLE_MAX - 1, SAMPLE_MAX).astype(np.int64)
    return re, im


def noise_variance(snr_db):
    """N0 per receive stream for a mean layer power per stream of H_RMS^2."""
    return H_RMS ** 2 / 10.0 ** (np.asarray(snr_db) / 10)


def encode_n0(n0, rng=None):
    """Mantissa and exponent of N0. With rng, a random non-minimal exponent
    is chosen now and then to cover unnormalized mantissas."""
    n0 = max(float(n0), 0.0)
    exponent = 0
    while n0 / 2 ** exponent > 65535:
        exponent += 1
    if rng is not None and rng.random() < 0.3:
        exponent = min(31, exponent + int(rng.integers(0, 4)))
    mantissa = int(min(65535, round(n0 / 2 ** exponent)))
    return mantissa, exponent


def transmit(rng, h, qm_list, nre, n0):
    """Random symbols for every layer and the received samples.
    h is (16, nl) complex. Returns symbol indices (nre, nl), the symbols and
    y (nre, 16) complex before quantization."""
    nl = h.shape[-1]
    index = np.stack([rng.integers(0, 1 << qm_list[k], size=nre) for k in range(nl)], axis=-1)
    symbols = np.stack([constellation(qm_list[k])[index[:, k]] for k in range(nl)], axis=-1)
    noise = (rng.standard_normal((nre, 16)) + 1j * rng.standard_normal((nre, 16))) * np.sqrt(n0 / 2)
    y = symbols @ h.T + noise
    return index, symbols, y


# -----------------------------------------------------------------------------
# Interference and covariance records
# -----------------------------------------------------------------------------

def interferers(rng, shape, count, inr_db, n0):
    """Rayleigh channels (..., 16, count) of interfering streams of unit
    symbol energy, each received at inr_db above N0 per stream."""
    g = (rng.standard_normal(shape + (16, count)) + 1j * rng.standard_normal(shape + (16, count))) / np.sqrt(2)
    return g * np.sqrt(np.asarray(n0)[..., None, None] * 10.0 ** (np.asarray(inr_db) / 10))


def covariance(g, n0):
    """Interference-plus-noise covariance (..., 16, 16)."""
    return g @ np.swapaxes(g.conj(), -1, -2) + np.asarray(n0)[..., None, None] * np.eye(16)


def encode_covariance(r):
    """Record integers (upper triangle, diagonal quadrature zero) and the
    smallest exponent e_R for which every component fits 16 bits."""
    r = np.asarray(r)
    n = r.shape[-1]
    upper = np.triu(np.ones((n, n), dtype=bool))
    peak = np.max(np.where(upper, np.maximum(np.abs(r.real), np.abs(r.imag)), 0), axis=(-1, -2))
    exponent = np.zeros(r.shape[:-2], dtype=np.int64)
    while True:
        scaled = peak / 2.0 ** exponent
        grow = np.round(scaled) > SAMPLE_MAX
        if not np.any(grow):
            break
        exponent = np.where(grow, exponent + 1, exponent)
    exponent = np.minimum(exponent, 31)
    scale = 2.0 ** exponent[..., None, None]
    r_re = np.where(upper, np.clip(np.round(r.real / scale), -SAMPLE_MAX - 1, SAMPLE_MAX), 0).astype(np.int64)
    r_im = np.where(upper & ~np.eye(n, dtype=bool),
                    np.clip(np.round(r.imag / scale), -SAMPLE_MAX - 1, SAMPLE_MAX), 0).astype(np.int64)
    return r_re, r_im, exponent


def decode_covariance(r_re, r_im, exponent):
    """The Hermitian R that a record stands for."""
    n = r_re.shape[-1]
    upper = np.triu(np.ones((n, n), dtype=bool), 1)
    value = (r_re + 1j * r_im) * 2.0 ** np.asarray(exponent)[..., None, None]
    diagonal = np.real(np.diagonal(value, axis1=-2, axis2=-1))
    full = np.where(upper, value, np.swapaxes(value.conj(), -1, -2))
    full = np.where(np.eye(n, dtype=bool), 0, full)
    return full + diagonal[..., None] * np.eye(n)


def boundary_axis(rng, count, qm, wide_share=0.0):
    """Axis components (s2.13) close to the bit boundaries of the PAM, so
    that the LLR of one bit stays inside the byte at the demapper's SINR
    limit, with a share of them drawn over the whole range."""
    k_bits = qm // 2
    amplitude = softbits.AMPLITUDE[qm]
    boundaries = 2 * np.arange(-(1 << (k_bits - 1)) + 1, 1 << (k_bits - 1))
    # a step of X moves the LLR of a boundary bit at the limit by about
    # Aq 2^-12, so the reach spans LLRs of -160 to 160
    reach = (160 << 12) // amplitude
    values = ((rng.choice(boundaries, size=count) * amplitude + 4) >> 3) + rng.integers(-reach, reach + 1, size=count)
    if wide_share > 0:
        wide = rng.random(count) < wide_share
        values[wide] = rng.integers(-(1 << 15), 1 << 15, size=int(wide.sum()))
    return values
