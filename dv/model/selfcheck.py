#!/usr/bin/env python3
# =============================================================================
# selfcheck.py : independent checks of the reference models
# =============================================================================

import os
import sys

import numpy as np
import py3gpp

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import accuracy
import arrays
import double_model
import fixedpoint
import irc
import ldl
import softbits
import stimulus

NAMES = {2: "qpsk", 4: "16qam", 6: "64qam", 8: "256qam"}
results = []


def check(name, ok, detail=""):
    results.append(ok)
    print("%-48s %s %s" % (name, "pass" if ok else "FAIL", detail))


# -----------------------------------------------------------------------------
# Constellations and demapper signs against py3gpp
# -----------------------------------------------------------------------------

def check_constellations():
    for qm, name in NAMES.items():
        index = np.arange(1 << qm)
        bits = stimulus.symbol_bits(index, qm).reshape(-1)
        reference = np.asarray(py3gpp.nrSymbolModulate(bits, name))
        error = np.max(np.abs(reference - stimulus.constellation(qm)))
        check("constellation %s against nrSymbolModulate" % name, error < 1e-12, "max error %.1e" % error)


def check_demapper_signs(rng):
    for qm, name in NAMES.items():
        count = 4000
        bits = rng.integers(0, 2, size=(count, qm))
        symbols = np.asarray(py3gpp.nrSymbolModulate(bits.reshape(-1), name))
        noisy = symbols + 0.02 * (rng.standard_normal(count) + 1j * rng.standard_normal(count)) / np.sqrt(1 << qm)
        x_re = np.round(noisy.real * 2 ** 13).astype(np.int64)
        x_im = np.round(noisy.imag * 2 ** 13).astype(np.int64)

        # SINR 30 dB as m 2^(e - 15)
        llr, _ = softbits.demap_layer(x_re, x_im, 1000 * 2 ** 5, 10, qm)
        wrong = int(np.sum((llr > 0) != (bits == 0)))
        check("demapper signs %s against transmitted bits" % name, wrong == 0, "%d wrong of %d" % (wrong, llr.size))

        if qm <= 4:
            soft = np.asarray(py3gpp.nrSymbolDemodulate((x_re + 1j * x_im) / 2 ** 13, name.upper(), 1e-3))
            soft = soft.reshape(count, qm)
            strong = np.abs(soft) > 1e-6
            wrong = int(np.sum((np.sign(llr) != np.sign(soft)) & strong))
            check("demapper signs %s against nrSymbolDemodulate" % name, wrong == 0,
                  "%d differ of %d" % (wrong, int(strong.sum())))

        saturated = 127 * (1 - 2 * bits)
        mu_re, mu_im, variance = softbits.mean_symbol(saturated, qm)
        error = np.max(np.abs((mu_re + 1j * mu_im) / 2 ** 13 - symbols))
        check("mapper mean of saturated priors %s" % name, error < 3e-3, "max error %.1e" % error)


# -----------------------------------------------------------------------------
# Arithmetic against floating point
# -----------------------------------------------------------------------------

def check_reciprocal(rng):
    values = np.concatenate([rng.integers(1, 1 << 40, size=20000), np.arange(1, 5000)])
    worst = 0.0
    for value in values:
        mantissa, exponent = ldl.recip(int(value))
        worst = max(worst, abs(mantissa * 2.0 ** (-18 - exponent) * value - 1))
    # one Newton step from a 64-entry table leaves (1/128)^2, plus rounding
    check("reciprocal relative error", worst < 2 ** -14 + 2 ** -16, "max %.2e" % worst)


def check_db_table():
    worst = 0.0
    for mantissa in range(1 << 15, 1 << 16, 7):
        for exponent in (-10, 0, 7, 19):
            value = ldl.sinr_db(mantissa, exponent) / 256
            worst = max(worst, abs(value - 10 * np.log10(mantissa * 2.0 ** (exponent - 15))))
    check("SINR in dB against 10 log10", worst < 0.04, "max error %.4f dB" % worst)


def check_ldl(rng):
    worst_sinr = 0.0
    worst_beta = 0.0
    for trial in range(300):
        nl = int(rng.integers(1, 9))
        h = stimulus.rayleigh(rng, (), nl, rng.uniform(0, 20))
        h_re, h_im = stimulus.quantize(h)
        n0_mant, n0_exp = stimulus.encode_n0(stimulus.noise_variance(rng.uniform(0, 40)))
        _, _, tt_re, tt_im, n0t, _ = arrays.gram(h_re, h_im, n0_mant, n0_exp)
        variance = rng.integers(256, 1 << 14, size=nl) if trial % 2 else None
        result = ldl.ldl_task(nl, tt_re, tt_im, n0t, variance)
        if result["flag"]:
            continue
        t = (tt_re + 1j * tt_im) / 2.0 ** 22
        t = np.triu(t) + np.triu(t, 1).conj().T
        prior = np.full(nl, n0t / 2.0 ** 22) if variance is None else n0t / 2.0 ** 22 / (variance / 2.0 ** 14)
        prior = np.minimum(prior, ldl.P_LIMIT / 2.0 ** ldl.W_FRAC)
        a_inv = np.real(np.diag(np.linalg.inv(t + np.diag(prior))))
        beta = 1 - prior * a_inv
        sinr = beta / (n0t / 2.0 ** 22 * a_inv)
        for k in range(nl):
            if result["sinrm"][k] == 0:
                continue
            fixed = result["sinrm"][k] * 2.0 ** (result["sinre"][k] - 15)
            worst_sinr = max(worst_sinr, abs(10 * np.log10(fixed / sinr[k])))
            worst_beta = max(worst_beta, abs(result["beta"][k] / 2.0 ** ldl.BETA_FRAC - beta[k]))
    check("LDL SINR against double", worst_sinr < 0.01, "max error %.4f dB" % worst_sinr)
    check("LDL beta against double", worst_beta < 1e-4, "max error %.1e" % worst_beta)


def check_mapper(rng):
    for qm in NAMES:
        priors = rng.integers(-127, 128, size=(5000, qm))
        mu_re, mu_im, v = softbits.mean_symbol(priors, qm)
        mean, variance = double_model.soft_symbols(priors / 4.0, qm)
        error_mu = np.max(np.abs((mu_re + 1j * mu_im) / 2 ** 13 - mean))
        error_var = np.max(np.abs(v / 2.0 ** 15 / softbits.ENERGY[qm] - variance))
        check("mapper %s against double" % NAMES[qm], error_mu < 1e-3 and error_var < 1e-3,
              "mu %.1e, variance %.1e" % (error_mu, error_var))


# -----------------------------------------------------------------------------
# Interference rejection combining
# -----------------------------------------------------------------------------

def check_irc_reciprocal(rng):
    values = np.concatenate([rng.integers(1, 1 << 40, size=20000), np.arange(1, 5000)])
    mantissa, exponent = irc.recip(values)
    differ = sum((int(m), int(e)) != ldl.recip(int(v)) for v, m, e in zip(values, mantissa, exponent))
    check("IRC reciprocal against the LDL reciprocal", differ == 0, "%d of %d differ" % (differ, len(values)))


def check_irc_factor(rng):
    """The batch factorization of the covariance program against the
    factor program's own on the matrices A of random tasks."""
    differ = 0
    compared = 0
    for trial in range(200):
        nl = int(rng.integers(1, 9))
        h = stimulus.rayleigh(rng, (), nl, rng.uniform(0, 20))
        h_re, h_im = stimulus.quantize(h)
        n0_mant, n0_exp = stimulus.encode_n0(stimulus.noise_variance(rng.uniform(0, 40)))
        _, _, tt_re, tt_im, n0t, _ = arrays.gram(h_re, h_im, n0_mant, n0_exp)
        result = ldl.ldl_task(nl, tt_re, tt_im, n0t)
        entry = np.vectorize(lambda v: ldl.sat(ldl.rnd(int(v), ldl.IN_SHIFT), ldl.W_FRAC + 2))
        t_re = entry(tt_re)
        t_im = entry(tt_im)
        a_re = np.triu(t_re, 1).T + np.diag(np.diag(t_re) + ldl.rnd(int(n0t), ldl.IN_SHIFT))
        a_im = -np.triu(t_im, 1).T
        # the range of L is checked below on the words of U L U^-1
        d, _, _, l_re, l_im, flag = irc.factor(a_re, a_im, ldl.W_FRAC - ldl.W_BITS)
        compared += 1

        # L words of U L U^-1, whose range also flags the task
        lower = np.tril(np.ones((nl, nl), dtype=bool), -1)
        layer_exp = np.array(result["u"])
        shift = 7 - layer_exp[:, None] + layer_exp[None, :]
        words = [np.where(lower, fixedpoint.shl(part, -shift), 0) for part in (l_re, l_im)]
        flag |= any(np.any(fixedpoint.is_sat(word, 18)) for word in words)
        same = list(d) == result["d"] and bool(flag) == bool(result["flag"])
        if same and not flag:
            for mine, theirs in zip(words, (result["pset"]["l_re"], result["pset"]["l_im"])):
                same &= np.array_equal(mine, np.array(theirs))
        differ += not same
    check("IRC factorization against the factor program", differ == 0, "%d of %d tasks differ" % (differ, compared))


def irc_segments(rng, count, nl, inr_db, interferers, snr_db=25.0, nre=72, scale=1.0):
    h = stimulus.rayleigh(rng, (count,), nl, 0.0) * scale
    h_re, h_im = stimulus.quantize(h)
    n0 = float(stimulus.noise_variance(snr_db)) * scale ** 2
    g = stimulus.interferers(rng, (count,), interferers, inr_db, np.full(count, n0))
    r_re, r_im, r_exp = stimulus.encode_covariance(stimulus.covariance(g, np.full(count, n0)))
    points = stimulus.constellation(8)
    symbols = points[rng.integers(0, 256, size=(count, nre, nl))]
    interference = (rng.standard_normal((count, nre, interferers)) +
                    1j * rng.standard_normal((count, nre, interferers))) / np.sqrt(2)
    noise = (rng.standard_normal((count, nre, 16)) + 1j * rng.standard_normal((count, nre, 16))) * np.sqrt(n0 / 2)
    y_re, y_im = stimulus.quantize(symbols @ np.swapaxes(h_re + 1j * h_im, -1, -2) +
                                   interference @ np.swapaxes(g, -1, -2) + noise)
    return {"h_re": h_re, "h_im": h_im, "r_re": r_re, "r_im": r_im, "r_exp": r_exp, "y_re": y_re, "y_im": y_im,
            "symbols": symbols, "n0": n0}


def irc_fixed(seg):
    front = irc.first_pass(seg["h_re"], seg["h_im"], seg["r_re"], seg["r_im"], seg["r_exp"], seg["y_re"], seg["y_im"])
    white = front["white"]
    pset, mantissa, exponent, flag, _ = accuracy.ldl_batch(white["tt_re"], white["tt_im"], white["n0t"], None,
                                                           white["flag"])
    x_re, x_im = arrays.array_b(pset, front["b_re"], front["b_im"])
    return (x_re + 1j * x_im) / 2.0 ** 13, accuracy.fixed_sinr_db(mantissa, exponent), flag


def check_irc_whitening(rng, h_scale=1.0, label=""):
    seg = irc_segments(rng, 200, 8, 10.0, 4, scale=h_scale)
    wset = irc.covariance(seg["r_re"], seg["r_im"], seg["r_exp"])
    white = irc.whiten(wset, seg["h_re"], seg["h_im"])
    r = stimulus.decode_covariance(seg["r_re"], seg["r_im"], seg["r_exp"])
    h = seg["h_re"] + 1j * seg["h_im"]
    x = np.linalg.solve(r, h)
    x_fixed = (white["x_re"] + 1j * white["x_im"]) * 2.0 ** -white["kx"][:, None, None]
    error_x = float(np.max(np.linalg.norm(x_fixed - x, axis=(-2, -1)) / np.linalg.norm(x, axis=(-2, -1))))
    t = np.swapaxes(h.conj(), -1, -2) @ x
    scale = 2.0 ** (white["s"] - 22)[:, None, None]
    t_fixed = (white["tt_re"] + 1j * white["tt_im"]) * scale * 2.0 ** -white["kx"][:, None, None]
    upper = np.triu(np.ones((8, 8), dtype=bool))
    error_t = float(np.max(np.abs(np.where(upper, t_fixed - t, 0)) /
                           np.max(np.abs(np.diagonal(t, axis1=-2, axis2=-1)), axis=-1)[:, None, None]))
    unit = white["n0t"] * 2.0 ** (white["s"] - 22 - white["kx"])
    # The limits are 2^-8. The SINR figures of the accuracy run are the real measure.
    check("IRC X against R^-1 H" + label, error_x < 2 ** -8 and not np.any(wset["flag"]),
          "max relative error %.1e" % error_x)
    check("IRC T_w against H^H R^-1 H" + label, error_t < 2 ** -8,
          "max error %.1e of the largest diagonal entry" % error_t)
    check("IRC Whiten saturations" + label, not np.any(white["xsat"]), "%d" % int(white["xsat"].sum()))
    check("IRC whitened noise unit" + label, bool(np.all(unit == 1.0)),
          "N0~_w 2^(s_w - 22 - k_x) from %.3f to %.3f" % (unit.min(), unit.max()))


def check_irc_beats_mmse(rng):
    seg = irc_segments(rng, 200, 8, 20.0, 1)
    x_fixed, _, flag = irc_fixed(seg)
    h = seg["h_re"] + 1j * seg["h_im"]
    y = seg["y_re"] + 1j * seg["y_im"]
    r = stimulus.decode_covariance(seg["r_re"], seg["r_im"], seg["r_exp"])
    x_irc, _, _ = double_model.detect_irc(h, y, r)
    x_mmse, _, _ = double_model.detect(h, y, np.real(np.trace(r, axis1=-2, axis2=-1)) / 16)
    fixed_db = accuracy.measured_db(x_fixed, seg["symbols"]).mean(axis=0)
    irc_db = accuracy.measured_db(x_irc, seg["symbols"]).mean(axis=0)
    mmse_db = accuracy.measured_db(x_mmse, seg["symbols"]).mean(axis=0)
    gain = float(np.min(fixed_db - mmse_db))
    check("IRC beats MMSE, one interferer at 20 dB", gain > 1.0 and not np.any(flag),
          "fixed IRC %.2f dB, double IRC %.2f dB, double MMSE %.2f dB, least gain %.2f dB" % (
              fixed_db.mean(), irc_db.mean(), mmse_db.mean(), gain))


def check_irc_white_noise(rng):
    """R = N0 I against the non-IRC chain on the same samples."""
    count = 200
    seg = irc_segments(rng, count, 8, 0.0, 0)
    n0_mant, n0_exp = stimulus.encode_n0(seg["n0"])
    while n0_mant >= 1 << 15:
        n0_mant, n0_exp = (n0_mant + 1) >> 1, n0_exp + 1
    seg["r_re"] = np.broadcast_to(np.diag(np.full(16, n0_mant)), (count, 16, 16)).astype(np.int64)
    seg["r_im"] = np.zeros((count, 16, 16), dtype=np.int64)
    seg["r_exp"] = np.full(count, n0_exp)
    x_irc, reported_irc, flag = irc_fixed(seg)

    _, _, tt_re, tt_im, n0t, s = arrays.gram(seg["h_re"], seg["h_im"], n0_mant, n0_exp)
    b_re, b_im, _ = arrays.matched_filter(seg["h_re"], seg["h_im"], seg["y_re"], seg["y_im"], s)
    pset, mantissa, exponent, _, _ = accuracy.ldl_batch(tt_re, tt_im, n0t)
    x_re, x_im = arrays.array_b(pset, b_re, b_im)
    reported = accuracy.fixed_sinr_db(mantissa, exponent)
    measured_gap = accuracy.measured_db(x_irc, seg["symbols"]).mean(axis=0) - \
        accuracy.measured_db((x_re + 1j * x_im) / 2.0 ** 13, seg["symbols"]).mean(axis=0)
    reported_gap = reported_irc.mean(axis=0) - reported.mean(axis=0)
    worst = float(max(np.max(np.abs(measured_gap)), np.max(np.abs(reported_gap))))
    check("IRC with R = N0 I against the non-IRC SINR", worst < 0.1 and not np.any(flag),
          "max difference %.4f dB" % worst)


def main():
    rng = np.random.default_rng(7)
    check_constellations()
    check_demapper_signs(rng)
    check_reciprocal(rng)
    check_db_table()
    check_ldl(rng)
    check_mapper(rng)
    irc_rng = np.random.default_rng(11)
    check_irc_reciprocal(irc_rng)
    check_irc_factor(irc_rng)
    check_irc_whitening(irc_rng)
    check_irc_whitening(irc_rng, 4.0, ", H at rms 2^13")
    check_irc_beats_mmse(irc_rng)
    check_irc_white_noise(irc_rng)
    failed = results.count(False)
    print("%d checks, %d failed" % (len(results), failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
