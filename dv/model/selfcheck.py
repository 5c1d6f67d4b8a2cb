#!/usr/bin/env python3
# =============================================================================
# selfcheck.py : independent checks of the reference models
# =============================================================================

import os
import sys

import numpy as np
import py3gpp

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import arrays
import double_model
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


def main():
    rng = np.random.default_rng(7)
    check_constellations()
    check_demapper_signs(rng)
    check_reciprocal(rng)
    check_db_table()
    check_ldl(rng)
    check_mapper(rng)
    failed = results.count(False)
    print("%d checks, %d failed" % (len(results), failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
