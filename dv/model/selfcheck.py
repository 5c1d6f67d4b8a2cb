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
import precoder
import softbits
import stimulus

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "scripts"))

import gen_rsqrt_table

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


# SINRs (M, e) across 2^13, 2^14 and 2^16, in rising order, and the limit
LADDER = ((32768, 12), (65535, 12), (32768, 13), (32769, 13), (65535, 13), (32768, 14), (32769, 14),
          (65535, 15), (32768, 16), (32769, 16), (65535, 16), (32768, 17), (65535, 127))
LADDER_LIMIT = 1


def check_sinr_ladder(rng):
    for qm, name in NAMES.items():
        count = 4000
        x_re = stimulus.boundary_axis(rng, count, qm)
        x_im = stimulus.boundary_axis(rng, count, qm)
        priors = rng.integers(-128, 128, size=(count, qm))
        plain = [softbits.demap_layer(x_re, x_im, m, e, qm)[0] for m, e in LADDER]
        fed = [softbits.demap_layer(x_re, x_im, m, e, qm, priors)[0] for m, e in LADDER]
        falls = sum(int(np.sum(np.abs(high) < np.abs(low))) for low, high in zip(plain, plain[1:]))
        inside = int(np.sum((np.abs(plain[LADDER_LIMIT]) > 0) & (np.abs(plain[LADDER_LIMIT]) < 127)))
        check("demapper LLRs rising across 2^13 to 2^16 %s" % name, falls == 0 and inside > 0,
              "%d falls, %d LLRs inside the byte at the limit" % (falls, inside))
        differ = sum(int(np.sum(llr != fed[LADDER_LIMIT])) for llr in fed[LADDER_LIMIT + 1:])
        check("demapper LLRs above the SINR limit %s" % name, differ == 0,
              "%d of %d differ from the limit's, with priors" % (differ, fed[0].size * (len(LADDER) - 2)))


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


# -----------------------------------------------------------------------------
# Precoder weights
# -----------------------------------------------------------------------------

def precoder_prb(s_re, s_im, lam, norm, read_err=False):
    n0_mant, n0_exp = stimulus.encode_n0(lam)
    record = precoder.pack_record(s_re, s_im, n0_mant, n0_exp)
    result = precoder.precoder_task(s_re.shape[-1], record, norm, read_err)
    result["lambda"] = n0_mant * 2.0 ** n0_exp
    result["w"] = (result["w_re"] + 1j * result["w_im"]) / precoder.WEIGHT_ONE
    return result


def random_channel(rng, nl, spread_db, scale_low=-6.0, scale_high=3.9):
    h = stimulus.rayleigh(rng, (), nl, spread_db) * 2.0 ** rng.uniform(scale_low, scale_high)
    s_re, s_im = stimulus.quantize(h)
    return s_re, s_im, s_re + 1j * s_im


def check_precoder_tables():
    seeds = [gen_rsqrt_table.seed_entry(i) for i in range(precoder.RSQRT_ENTRIES)]
    roots = [gen_rsqrt_table.root_entry(nl) for nl in range(1, 9)]
    check("inverse square root table against its generator",
          seeds == [int(v) for v in precoder.RSQRT_TABLE] and roots == precoder.ROOT_TABLE)


def check_rsqrt(rng):
    values = np.concatenate([np.arange(1 << 16, 1 << 18), np.arange(1, 4096),
                             rng.integers(1, 1 << 51, size=100000)])
    result, half, steps = precoder.rsqrt(values)
    error = np.abs(result * 2.0 ** (-17 - half) * np.sqrt(values.astype(float)) - 1)
    fits = (np.max(np.abs(steps["delta"])) < 1 << 15 and np.max(steps["root"]) < 1 << 18 and
            np.max(result) < 1 << 18 and np.max(steps["seed"]) < 1 << 15)
    check("inverse square root relative error", float(error.max()) < 1e-4 and fits,
          "max %.2e, |D| up to %d" % (error.max(), np.max(np.abs(steps["delta"]))))


def check_precoder_single_layer(rng):
    """One layer against conj(s) / ||s||, which both normalizations give."""
    worst_fixed = 0.0
    worst_double = 0.0
    flagged = 0
    for trial in range(300):
        s_re, s_im, s = random_channel(rng, 1, 0.0, -8.0)
        lam = float(np.sum(np.abs(s) ** 2)) * 10 ** rng.uniform(-4, 1)
        closed = np.conj(s) / np.linalg.norm(s)
        for norm in (0, 1):
            result = precoder_prb(s_re, s_im, lam, norm)
            flagged += result["flag"]
            worst_fixed = max(worst_fixed, float(np.max(np.abs(result["w"] - closed))) * precoder.WEIGHT_ONE)
            reference = double_model.normalize_weights(double_model.rzf(s, result["lambda"]), norm)
            worst_double = max(worst_double, float(np.max(np.abs(reference - closed))))
    check("precoder one layer against conj(s) / ||s||", worst_fixed < 4 and flagged == 0,
          "max %.2f LSB of s1.14, %d flagged" % (worst_fixed, flagged))
    check("double RZF one layer against conj(s) / ||s||", worst_double < 1e-12, "max %.1e" % worst_double)


def check_precoder_zero_forcing(rng):
    """lambda = 0 on a full-rank S gives S^T W diagonal."""
    worst = 0.0
    flagged = 0
    for trial in range(200):
        nl = int(rng.integers(2, 9))
        s_re, s_im, s = random_channel(rng, nl, rng.uniform(0, 20))
        result = precoder_prb(s_re, s_im, 0.0, trial % 2)
        flagged += result["flag"]
        product = s.T @ result["w"]
        diagonal = np.abs(np.diag(product))
        worst = max(worst, float(np.max(np.abs(product - np.diag(np.diag(product)))) / diagonal.min()))
    check("precoder lambda = 0, S^T W diagonal", worst < 0.01 and flagged == 0,
          "largest off-diagonal %.1e of the smallest diagonal entry, %d flagged" % (worst, flagged))


def check_precoder_against_double(rng):
    """Column powers and normalization of random PRBs against double RZF."""
    worst_db = 0.0
    worst_norm = 0.0
    worst_weight = 0.0
    flagged = 0
    for trial in range(300):
        nl = int(rng.integers(1, 9))
        s_re, s_im, s = random_channel(rng, nl, rng.uniform(0, 20))
        tmax = float(np.max(np.sum(np.abs(s) ** 2, axis=0)))
        lam = tmax * 10 ** rng.uniform(-3.5, 0)
        norm = trial % 2
        result = precoder_prb(s_re, s_im, lam, norm)
        flagged += result["flag"]
        if result["flag"]:
            continue
        raw = double_model.rzf(s, result["lambda"])
        power_db = 10 * np.log10(np.sum(np.abs(raw) ** 2, axis=0))
        worst_db = max(worst_db, float(np.max(np.abs(result["col_db"][:nl] / 256.0 - power_db))))
        column = np.sum(np.abs(result["w"]) ** 2, axis=0)
        target = np.ones(nl) if norm == 0 else np.full(1, float(nl))
        measured = column if norm == 0 else np.array([column.sum()])
        worst_norm = max(worst_norm, float(np.max(np.abs(measured / target - 1))))
        reference = double_model.normalize_weights(raw, norm)
        worst_weight = max(worst_weight, float(np.linalg.norm(result["w"] - reference) / np.linalg.norm(reference)))
    check("precoder column power in dB against double", worst_db < 0.05 and flagged == 0,
          "max error %.4f dB, %d flagged" % (worst_db, flagged))
    check("precoder normalization", worst_norm < 1e-3, "max relative error %.1e" % worst_norm)
    check("precoder weights against double RZF", worst_weight < 1e-2, "max relative error %.1e" % worst_weight)


def check_precoder_flags(rng):
    zero_column = rank_deficient = read_error = 0
    trials = 50
    for trial in range(trials):
        nl = int(rng.integers(2, 9))
        s_re, s_im, s = random_channel(rng, nl, 0.0, -2.0)
        lam = float(np.max(np.sum(np.abs(s) ** 2, axis=0))) * 1e-2
        layer = int(rng.integers(0, nl))

        # a zero column under regularization: zero norm, every weight zero
        z_re, z_im = s_re.copy(), s_im.copy()
        z_re[:, layer] = 0
        z_im[:, layer] = 0
        result = precoder_prb(z_re, z_im, lam, trial % 2)
        zero_column += (result["flag"] and result["znorm"] and not result["ldl_flag"] and
                        not np.any(result["w_re"]) and not np.any(result["w_im"]) and not np.any(result["col_db"]))

        # zero-forcing of a rank-deficient S: the pivot flags
        d_re, d_im = s_re.copy() >> 1, s_im.copy() >> 1
        other = (layer + 1) % nl
        third = (layer + 2) % nl
        if nl >= 3:
            d_re[:, layer] = d_re[:, other] + d_re[:, third]
            d_im[:, layer] = d_im[:, other] + d_im[:, third]
        else:
            d_re[:, layer] = d_re[:, other]
            d_im[:, layer] = d_im[:, other]
        result = precoder_prb(d_re, d_im, 0.0, trial % 2)
        rank_deficient += result["flag"] and result["ldl_flag"] and not np.any(result["w_re"])

        # a read error flags a PRB whose weights would be good
        result = precoder_prb(s_re, s_im, lam, trial % 2, read_err=True)
        read_error += result["flag"] and not result["znorm"] and not np.any(result["w_re"]) and \
            not np.any(result["w_im"]) and not np.any(result["col_db"]) and result["wsat"] == 0
    check("precoder zero column flags with zero weights", zero_column == trials, "%d of %d" % (zero_column, trials))
    check("precoder rank-deficient zero-forcing flags", rank_deficient == trials, "%d of %d" % (rank_deficient, trials))
    check("precoder read error flags with zero weights", read_error == trials, "%d of %d" % (read_error, trials))


def check_precoder_twins(rng):
    """Two identical columns: never flagged at lambda >= TWIN_CLEAR T_max with
    finite weights near double RZF, always at lambda <= TWIN_FLAG T_pair."""
    clear = flagged = 0
    worst = 0.0
    trials = 200
    for trial in range(trials):
        nl = int(rng.integers(2, 9))
        s_re, s_im, s = random_channel(rng, nl, rng.uniform(0, 20))
        first, second = rng.choice(nl, 2, replace=False)
        s_re[:, second] = s_re[:, first]
        s_im[:, second] = s_im[:, first]
        s = s_re + 1j * s_im
        power = np.sum(np.abs(s) ** 2, axis=0)
        n0_mant, n0_exp = stimulus.encode_n0(power.max() * precoder.TWIN_CLEAR)
        lam = (n0_mant + 1) * 2.0 ** n0_exp
        result = precoder_prb(s_re, s_im, lam, trial % 2)
        if not result["flag"]:
            clear += 1
            reference = double_model.normalize_weights(double_model.rzf(s, result["lambda"]), trial % 2)
            worst = max(worst, float(np.linalg.norm(result["w"] - reference) / np.linalg.norm(reference)))
        result = precoder_prb(s_re, s_im, power[first] * precoder.TWIN_FLAG, trial % 2)
        flagged += result["flag"]
    check("precoder identical columns at TWIN_CLEAR", clear == trials and worst < 0.05,
          "%d of %d clear, weights within %.3f of double" % (clear, trials, worst))
    check("precoder identical columns at TWIN_FLAG", flagged == trials, "%d of %d flagged" % (flagged, trials))


def check_precoder_ranges(rng):
    """Right-hand sides and array B's staged c stay inside their words on
    peaked columns, full-scale entries and lambda far above T."""
    worst_rhs = worst_c = 0
    for trial in range(400):
        nl = int(rng.integers(1, 9))
        s_re, s_im, s = random_channel(rng, nl, rng.uniform(0, 40))
        if trial % 4 == 0:
            antenna = rng.integers(0, 16, size=nl)
            for layer in range(nl):
                keep = s_re[antenna[layer], layer], s_im[antenna[layer], layer]
                s_re[:, layer] = 0
                s_im[:, layer] = 0
                s_re[antenna[layer], layer] = -32768 if trial % 8 == 0 else keep[0]
                s_im[antenna[layer], layer] = -32768 if trial % 8 == 0 else keep[1]
        if trial % 4 == 1:
            s_re = np.where(s_re >= 0, 32767, -32768)
            s_im = np.where(s_im >= 0, 32767, -32768)
        s = s_re + 1j * s_im
        tmax = float(np.max(np.sum(np.abs(s) ** 2, axis=0)))
        lam = tmax * 10 ** rng.uniform(-4, 3) if trial % 3 else 0.0
        result = precoder_prb(s_re, s_im, lam, 0)
        rhs = np.maximum(np.abs(result["rhs_re"]), np.abs(result["rhs_im"])).max()
        worst_rhs = max(worst_rhs, int(rhs))
        if result["ldl_flag"]:
            continue
        shift = 2 + result["pset"]["u"][None, :]
        staged = np.maximum(np.abs(fixedpoint.shl(result["rhs_re"], shift)), np.abs(fixedpoint.shl(result["rhs_im"], shift)))
        worst_c = max(worst_c, int(staged.max()))
    check("precoder right-hand sides inside their words", worst_rhs < 1 << 15 and worst_c < 1 << 17,
          "b~ up to %d, c up to %d" % (worst_rhs, worst_c))


def check_precoder_saturation():
    """Total normalization with one weak layer on a single antenna, which
    then holds nearly all of the power NL in one entry."""
    rng = np.random.default_rng(3)
    s_re, s_im, s = random_channel(rng, 8, 0.0, 0.0, 0.0)
    s_re[:, 5] = 0
    s_im[:, 5] = 0
    lam = float(np.max(np.sum(np.abs(s) ** 2, axis=0))) * 2e-3
    s_re[9, 5] = int(round(np.sqrt(lam)))
    result = precoder_prb(s_re, s_im, lam, 1)
    peak = int(result["w_re"][9, 5])
    check("precoder weight saturation counted", result["wsat"] == 1 and peak == 32767 and not result["flag"],
          "WSAT %d, W_9,5 = %d" % (result["wsat"], peak))


def check_precoder_batch(rng):
    """The batch path of the accuracy run against precoder_task."""
    differ = 0
    for trial in range(60):
        nl = int(rng.integers(1, 9))
        s_re, s_im, s = random_channel(rng, nl, rng.uniform(0, 30))
        lam = float(np.max(np.sum(np.abs(s) ** 2, axis=0))) * 10 ** rng.uniform(-5, 0)
        n0_mant, n0_exp = stimulus.encode_n0(lam)
        front = precoder.precoder_batch(s_re[None], s_im[None], n0_mant, n0_exp)
        for norm in (0, 1):
            single = precoder_prb(s_re, s_im, lam, norm)
            stage = precoder.normalize(front["z_re"], front["z_im"], front["exp"], nl, norm, front["flag"])
            same = (np.array_equal(stage["w_re"][0], single["w_re"]) and
                    np.array_equal(stage["w_im"][0], single["w_im"]) and
                    np.array_equal(stage["col_db"][0], single["col_db"][:nl]) and
                    int(stage["wsat"][0]) == single["wsat"] and bool(stage["znorm"][0]) == single["znorm"])
            differ += not same
    check("precoder batch path against precoder_task", differ == 0, "%d of 120 differ" % differ)


def main():
    rng = np.random.default_rng(7)
    check_constellations()
    check_demapper_signs(rng)
    check_sinr_ladder(np.random.default_rng(17))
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
    precoder_rng = np.random.default_rng(13)
    check_precoder_tables()
    check_rsqrt(precoder_rng)
    check_precoder_single_layer(precoder_rng)
    check_precoder_zero_forcing(precoder_rng)
    check_precoder_against_double(precoder_rng)
    check_precoder_flags(precoder_rng)
    check_precoder_twins(precoder_rng)
    check_precoder_ranges(precoder_rng)
    check_precoder_saturation()
    check_precoder_batch(precoder_rng)
    failed = results.count(False)
    print("%d checks, %d failed" % (len(results), failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
