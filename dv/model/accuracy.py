#!/usr/bin/env python3
# =============================================================================
# accuracy.py : fixed-point against double-precision detector accuracy
# =============================================================================

import argparse
import concurrent.futures
import os
import sys
import time

# The workers run in parallel already, so each keeps to one BLAS thread.
for variable in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import arrays
import double_model
import irc
import ldl
import precoder
import softbits
import stimulus
from fixedpoint import msb

SINR_TARGET_DB = 0.1
FLIP_TARGET = 0.001
FLIP_MAGNITUDE = 2.0
NL = 8
LLR_MAX = 127


# -----------------------------------------------------------------------------
# Fixed-point chain on a batch of channels
# -----------------------------------------------------------------------------

def ldl_batch(tt_re, tt_im, n0t, variance=None, cov_flag=None):
    count = tt_re.shape[0]
    fields = {name: np.zeros((count, NL, NL), dtype=np.int64) for name in ("l_re", "l_im", "tp_re", "tp_im")}
    for name in ("dm", "gm", "sh", "u"):
        fields[name] = np.zeros((count, NL), dtype=np.int64)
    mantissa = np.zeros((count, NL), dtype=np.int64)
    exponent = np.zeros((count, NL), dtype=np.int64)
    flag = np.zeros(count, dtype=bool)
    beta = np.zeros((count, NL))
    for channel in range(count):
        task_variance = None if variance is None else variance[channel]
        if cov_flag is None:
            result = ldl.ldl_task(NL, tt_re[channel], tt_im[channel], int(n0t[channel]), task_variance)
        else:
            result = irc.factor_task(NL, tt_re[channel], tt_im[channel], int(n0t[channel]), task_variance,
                                     cov_flag[channel])
        for name, value in result["pset"].items():
            fields[name][channel] = value
        mantissa[channel] = result["sinrm"][:NL]
        exponent[channel] = result["sinre"][:NL]
        flag[channel] = result["flag"]
        if not result["flag"]:
            beta[channel] = np.asarray(result["beta"][:NL]) / 2.0 ** ldl.BETA_FRAC
    return fields, mantissa, exponent, flag, beta


def demap_batch(x_re, x_im, mantissa, exponent, flag, qm, priors=None):
    out = np.zeros(x_re.shape + (qm,), dtype=np.int64)
    for layer in range(NL):
        prior = None if priors is None else priors[:, :, layer]
        out[:, :, layer], _ = softbits.demap_layer(x_re[:, :, layer], x_im[:, :, layer],
                                                   mantissa[:, layer:layer + 1], exponent[:, layer:layer + 1],
                                                   qm, prior)
    out[flag] = 0
    return out


def fixed_sinr_db(mantissa, exponent):
    value = mantissa * 2.0 ** (exponent - 15)
    with np.errstate(divide="ignore"):
        return np.where(mantissa > 0, 10 * np.log10(np.maximum(value, 1e-300)), -np.inf)


def measured_db(x, symbols):
    error = np.mean(np.abs(x - symbols) ** 2, axis=1)
    power = np.mean(np.abs(symbols) ** 2, axis=1)
    with np.errstate(divide="ignore"):
        return 10 * np.log10(power / error)


def flips(fixed, reference):
    strong = np.abs(reference) > FLIP_MAGNITUDE
    changed = strong & (np.sign(fixed) != np.sign(reference))
    return int(changed.sum()), int(strong.sum())


# -----------------------------------------------------------------------------
# Priors and soft inputs shared by both modes
# -----------------------------------------------------------------------------

def decoder_priors(rng, bits, sigma):
    prior_nat = sigma ** 2 / 2 * (1 - 2 * bits) + sigma * rng.standard_normal(bits.shape)
    prior_bytes = np.clip(np.round(4 * prior_nat), -LLR_MAX, LLR_MAX).astype(np.int64)
    return prior_bytes, prior_bytes / 4.0


def soft_inputs(prior_bytes, qm, nre, floor):
    count = prior_bytes.shape[0]
    mu_re = np.zeros((count, nre, NL), dtype=np.int64)
    mu_im = np.zeros((count, nre, NL), dtype=np.int64)
    variance = np.zeros((count, NL), dtype=np.int64)
    for layer in range(NL):
        mu_re[:, :, layer], mu_im[:, :, layer], v = softbits.mean_symbol(prior_bytes[:, :, layer], qm)
        variance[:, layer] = softbits.segment_variance(v.sum(axis=1), qm, nre // 12, floor)
    return mu_re, mu_im, variance


def double_soft_inputs(prior_used, qm, floor):
    mean, var = double_model.soft_symbols(prior_used, qm)
    return mean, np.maximum(var.mean(axis=1), floor / 2.0 ** 14)


def double_llrs(x_double, sinr_double, qm, prior_used=None):
    return np.stack([double_model.maxlog(x_double[:, :, k], sinr_double[:, k:k + 1], qm,
                                         None if prior_used is None else prior_used[:, :, k])
                     for k in range(NL)], axis=2)


# -----------------------------------------------------------------------------
# One batch of channels
# -----------------------------------------------------------------------------

def run_batch(seed, count, args, saturated=None):
    arrays.L_FRAC = args.l_frac
    arrays.V_GUARD = args.solve_guard
    rng = np.random.default_rng(seed)
    totals = {}
    qm = args.qm
    nre = args.res
    h = stimulus.rayleigh(rng, (count,), NL, args.spread)
    h_re, h_im = stimulus.quantize(h)
    h_q = h_re + 1j * h_im
    n0_mant, n0_exp = stimulus.encode_n0(stimulus.noise_variance(args.snr))
    n0 = n0_mant * 2.0 ** n0_exp

    points = stimulus.constellation(qm)
    index = rng.integers(0, 1 << qm, size=(count, nre, NL))
    symbols = points[index]
    bits = stimulus.symbol_bits(index, qm)
    noise = (rng.standard_normal((count, nre, 16)) + 1j * rng.standard_normal((count, nre, 16))) * np.sqrt(n0 / 2)
    y_re, y_im = stimulus.quantize(symbols @ np.swapaxes(h_q, -1, -2) + noise)
    y_q = y_re + 1j * y_im

    # first pass, fixed point
    _, _, tt_re, tt_im, n0t, s = arrays.gram(h_re, h_im, n0_mant, n0_exp)
    b_re, b_im, _ = arrays.matched_filter(h_re, h_im, y_re, y_im, s)
    if saturated is None:
        first_pass(totals, count, args, tt_re, tt_im, n0t, b_re, b_im, h_q, y_q, n0, symbols)

    # priors from a decoder model at a set reliability
    prior_bytes, prior_used = decoder_priors(rng, bits, args.prior_sigma)
    if saturated is not None:
        prior_bytes[:, :, saturated] = LLR_MAX * (1 - 2 * bits[:, :, saturated])
        prior_used = prior_bytes / 4.0

    # feedback pass, fixed point
    mu_re, mu_im, variance = soft_inputs(prior_bytes, qm, nre, args.floor)
    pset, mantissa, exponent, flag, beta_fixed = ldl_batch(tt_re, tt_im, n0t, variance)
    x_re, x_im = arrays.array_b(pset, b_re, b_im, mu_re, mu_im)
    llr_fixed = demap_batch(x_re, x_im, mantissa, exponent, flag, qm, prior_bytes)
    x_fixed = (x_re + 1j * x_im) / 2.0 ** 13

    # feedback pass, double precision
    mean, segment_var = double_soft_inputs(prior_used, qm, args.floor)

    # With saturated priors the double model takes the mapper's segment
    # variances, which stay a few LSB above the floor. It has no limit on the
    # prior term, so the error of the block's limit counts against it.
    if saturated is not None:
        segment_var = variance / 2.0 ** 14
    name = "feedback" if saturated is None else "layer %d" % saturated
    feedback_double(totals, name, count, args, h_q, y_q, n0, mean, segment_var, prior_used, symbols,
                    x_fixed, mantissa, exponent, flag, llr_fixed, beta_fixed)

    # The same limit as the LDL unit's, 16 in units of T 2^-s, leaves the
    # arithmetic alone to differ.
    if saturated is not None:
        variance_limit = n0 * 2.0 ** -s / (ldl.P_LIMIT / 2.0 ** ldl.W_FRAC)
        segment_var = np.maximum(segment_var, variance_limit[:, None])
        feedback_double(totals, name + " limited", count, args, h_q, y_q, n0, mean, segment_var, prior_used,
                        symbols, x_fixed, mantissa, exponent, flag, llr_fixed, beta_fixed)
    return totals


def feedback_double(totals, name, count, args, h_q, y_q, n0, mean, segment_var, prior_used, symbols,
                    x_fixed, mantissa, exponent, flag, llr_fixed, beta_fixed):
    x_double, beta_double, sinr_double = double_model.detect(h_q, y_q, np.full(count, n0), mean, segment_var)
    llr_double = double_llrs(x_double, sinr_double, args.qm, prior_used)
    record(totals, name, x_fixed, x_double, symbols, mantissa, exponent, sinr_double, flag,
           llr_fixed, llr_double)
    totals[name]["beta_fixed"].append(beta_fixed)
    totals[name]["beta_double"].append(beta_double)


def first_pass(totals, count, args, tt_re, tt_im, n0t, b_re, b_im, h_q, y_q, n0, symbols):
    qm = args.qm

    # fixed point
    pset, mantissa, exponent, flag, _ = ldl_batch(tt_re, tt_im, n0t)
    x_re, x_im = arrays.array_b(pset, b_re, b_im)
    llr_fixed = demap_batch(x_re, x_im, mantissa, exponent, flag, qm)
    x_fixed = (x_re + 1j * x_im) / 2.0 ** 13

    # double precision
    x_double, _, sinr_double = double_model.detect(h_q, y_q, np.full(count, n0))
    llr_double = double_llrs(x_double, sinr_double, qm)
    record(totals, "first", x_fixed, x_double, symbols, mantissa, exponent, sinr_double, flag,
           llr_fixed, llr_double)


def set_layers(count):
    global NL
    NL = count


def run_batch_irc(seed, count, args):
    set_layers(args.layers)
    irc.LR_FRAC = args.lr_frac
    irc.V_GUARD = args.v_guard
    irc.COLUMN_PEAK = args.column_peak
    arrays.L_FRAC = args.l_frac
    arrays.V_GUARD = args.solve_guard
    stimulus.H_RMS = 2.0 ** args.h_rms
    rng = np.random.default_rng(seed)
    totals = {}
    qm = args.qm
    nre = args.res
    h = stimulus.rayleigh(rng, (count,), NL, args.spread)
    h_re, h_im = stimulus.quantize(h)
    h_q = h_re + 1j * h_im
    n0 = stimulus.noise_variance(args.snr)
    g = stimulus.interferers(rng, (count,), args.interferers, args.inr, np.full(count, n0))
    r_re, r_im, r_exp = stimulus.encode_covariance(stimulus.covariance(g, np.full(count, n0)))
    r_q = stimulus.decode_covariance(r_re, r_im, r_exp)

    points = stimulus.constellation(qm)
    index = rng.integers(0, 1 << qm, size=(count, nre, NL))
    symbols = points[index]
    bits = stimulus.symbol_bits(index, qm)
    interference = (rng.standard_normal((count, nre, args.interferers)) +
                    1j * rng.standard_normal((count, nre, args.interferers))) / np.sqrt(2)
    noise = (rng.standard_normal((count, nre, 16)) + 1j * rng.standard_normal((count, nre, 16))) * np.sqrt(n0 / 2)
    y = symbols @ np.swapaxes(h_q, -1, -2) + interference @ np.swapaxes(g, -1, -2) + noise
    y_re, y_im = stimulus.quantize(y)
    y_q = y_re + 1j * y_im
    clipped = int(np.sum(np.abs(np.real(y)) > stimulus.SAMPLE_MAX) + np.sum(np.abs(np.imag(y)) > stimulus.SAMPLE_MAX))

    # first pass, fixed point
    front = irc.first_pass(h_re, h_im, r_re, r_im, r_exp, y_re, y_im)
    white = front["white"]
    cov_flag = white["flag"]
    pset, mantissa, exponent, flag, _ = ldl_batch(white["tt_re"], white["tt_im"], white["n0t"], None, cov_flag)
    x_re, x_im = arrays.array_b(pset, front["b_re"], front["b_im"])
    llr_fixed = demap_batch(x_re, x_im, mantissa, exponent, flag, qm)
    x_fixed = (x_re + 1j * x_im) / 2.0 ** 13

    # first pass, double precision
    x_double, _, sinr_double = double_model.detect_irc(h_q, y_q, r_q)
    llr_double = double_llrs(x_double, sinr_double, qm)
    record(totals, "first", x_fixed, x_double, symbols, mantissa, exponent, sinr_double, flag,
           llr_fixed, llr_double)
    entry = totals["first"]
    entry["cov_flagged"] = int(cov_flag.sum())
    entry["x_saturated"] = int(white["xsat"].sum())
    entry["condition"] = [np.linalg.cond(r_q)]
    entry["segment_saturations"] = [white["xsat"]]
    peak_bits = msb(np.maximum(np.maximum(np.abs(h_re), np.abs(h_im)).max(axis=-2), 1))
    entry["peak_columns"] = [np.bincount(np.maximum(peak_bits.ravel() - 11, 0), minlength=5)]
    entry["y_clipped"] = clipped
    entry["y_count"] = int(2 * y.size)

    # feedback pass from the stored record, fixed point
    prior_bytes, prior_used = decoder_priors(rng, bits, args.prior_sigma)
    mu_re, mu_im, variance = soft_inputs(prior_bytes, qm, nre, args.floor)
    pset, mantissa, exponent, flag, _ = ldl_batch(white["tt_re"], white["tt_im"], white["n0t"], variance, cov_flag)
    x_re, x_im = arrays.array_b(pset, front["b_re"], front["b_im"], mu_re, mu_im)
    llr_fixed = demap_batch(x_re, x_im, mantissa, exponent, flag, qm, prior_bytes)
    x_fixed = (x_re + 1j * x_im) / 2.0 ** 13

    # feedback pass, double precision
    mean, segment_var = double_soft_inputs(prior_used, qm, args.floor)
    x_double, _, sinr_double = double_model.detect_irc(h_q, y_q, r_q, mean, segment_var)
    llr_double = double_llrs(x_double, sinr_double, qm, prior_used)
    record(totals, "feedback", x_fixed, x_double, symbols, mantissa, exponent, sinr_double, flag,
           llr_fixed, llr_double)
    return totals


def record(totals, name, x_fixed, x_double, symbols, mantissa, exponent, sinr_double, flag,
           llr_fixed, llr_double):
    entry = totals.setdefault(name, {"measured_fixed": [], "measured_double": [], "reported_fixed": [],
                                     "reported_double": [], "flipped": 0, "strong": 0, "flagged": 0,
                                     "clamped": 0, "llr_error_sq": 0.0, "llr_error_max": 0.0, "llr_count": 0,
                                     "beta_fixed": [], "beta_double": []})
    entry["measured_fixed"].append(measured_db(x_fixed, symbols))
    entry["measured_double"].append(measured_db(x_double, symbols))
    entry["reported_fixed"].append(fixed_sinr_db(mantissa, exponent))
    entry["reported_double"].append(10 * np.log10(sinr_double))
    changed, strong = flips(llr_fixed, llr_double)
    entry["flipped"] += changed
    entry["strong"] += strong
    entry["flagged"] += int(flag.sum())
    entry["clamped"] += int(((mantissa == 0) & ~flag[:, None]).sum())
    inside = np.abs(4 * llr_double) < 127
    error = (llr_fixed - 4 * llr_double)[inside]
    entry["llr_error_sq"] += float(np.sum(error ** 2))
    entry["llr_error_max"] = max(entry["llr_error_max"], float(np.max(np.abs(error), initial=0)))
    entry["llr_count"] += int(inside.sum())


def merge(totals, part):
    for name, entry in part.items():
        target = totals.setdefault(name, {key: ([] if isinstance(value, list) else 0) for key, value in entry.items()})
        for key, value in entry.items():
            if isinstance(value, list):
                target[key].extend(value)
            elif key == "llr_error_max":
                target[key] = max(target[key], value)
            else:
                target[key] += value


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def report(totals, condition_limit=None, judged=True):
    """Prints every figure against its target and returns the count of
    misses. With judged False the accuracy figures are printed as info and
    only the Whiten saturations can fail."""
    failures = 0

    def verdict_of(met):
        nonlocal failures
        if not judged:
            return "info"
        failures += not met
        return "pass" if met else "FAIL"

    print("%-9s %-9s %-8s %s" % ("pass", "figure", "result", "per layer (fixed minus double, dB)"))
    for name, entry in totals.items():
        for kind in ("measured", "reported"):
            fixed = np.concatenate(entry[kind + "_fixed"])
            double = np.concatenate(entry[kind + "_double"])
            if not np.all(np.isfinite(fixed)):
                print("%-9s %-9s %-8s %d non-finite fixed-point values" % (
                    name, kind, verdict_of(False), int((~np.isfinite(fixed)).sum())))
                continue
            difference = fixed.mean(axis=0) - double.mean(axis=0)
            worst = float(np.max(np.abs(difference)))
            verdict = verdict_of(worst <= SINR_TARGET_DB)
            print("%-9s %-9s %-8s max %.4f dB (target %.2f), double mean %.2f dB: %s" % (
                name, kind, verdict, worst, SINR_TARGET_DB, double.mean(),
                " ".join("%+.4f" % value for value in difference)))
        fraction = entry["flipped"] / max(entry["strong"], 1)
        verdict = verdict_of(fraction <= FLIP_TARGET and entry["strong"] > 0)
        print("%-9s %-9s %-8s %.5f %% (%d) of %d LLRs above %.0f changed sign (target %.3f %%), "
              "%d flagged segments, %d clamped layers" % (
                  name, "signs", verdict, 100 * fraction, entry["flipped"], entry["strong"], FLIP_MAGNITUDE,
                  100 * FLIP_TARGET, entry["flagged"], entry["clamped"]))
        print("%-9s %-9s info     LLR error against 4 x double max-log where unsaturated: rms %.2f, max %.1f LSB" % (
            name, "llr", np.sqrt(entry["llr_error_sq"] / max(entry["llr_count"], 1)), entry["llr_error_max"]))
        if "condition" in entry:
            failures += report_whiten(name, entry, condition_limit)
    return failures


def report_whiten(name, entry, condition_limit):
    condition = np.concatenate(entry["condition"])
    saturations = np.concatenate(entry["segment_saturations"])
    columns = np.sum(entry["peak_columns"], axis=0)
    print("%-9s %-9s info     %d covariance flags, %d Whiten saturations in %d segments, condition number of R "
          "%.0f to %.0f (median %.0f)" % (name, "whiten", entry["cov_flagged"], entry["x_saturated"],
                                          int(np.count_nonzero(saturations)), condition.min(), condition.max(),
                                          np.median(condition)))
    print("%-9s %-9s info     columns of H by the bit of their peak: %d at 11 or below, %d at 12, %d at 13, "
          "%d at 14, %d at 15; %d of %d y components clipped" % (name, "channel", *columns, entry["y_clipped"],
                                                                 entry["y_count"]))
    if condition_limit is None:
        return 0
    inside = condition <= condition_limit
    hit = int(np.count_nonzero(saturations[inside]))
    verdict = "pass" if hit == 0 and np.any(inside) else "FAIL"
    print("%-9s %-9s %-8s %d of %d segments with a condition number of R up to %.0f saturate in Whiten "
          "(target 0), %d segments above it" % (name, "whiten", verdict, hit, int(inside.sum()), condition_limit,
                                               int((~inside).sum())))
    return verdict == "FAIL"


def layer_figures(entry, layer):
    """SINR differences of one run with one layer saturated: for the measured
    and reported SINR the mean of that layer, the worst other layer and the
    worst single channel of that layer, over channels without a clamp."""
    finite = np.ones(len(np.concatenate(entry["measured_fixed"])), dtype=bool)
    for kind in ("measured", "reported"):
        finite &= np.all(np.isfinite(np.concatenate(entry[kind + "_fixed"])), axis=1)
    figures = {"lost": int((~finite).sum())}
    for kind in ("measured", "reported"):
        fixed = np.concatenate(entry[kind + "_fixed"])
        double = np.concatenate(entry[kind + "_double"])
        difference = fixed[finite].mean(axis=0) - double[finite].mean(axis=0)
        others = np.delete(np.abs(difference), layer)
        channel = np.abs(fixed[finite, layer] - double[finite, layer])
        largest = float(np.max(np.abs(difference)))
        figures[kind] = (difference[layer], float(others.max()), float(channel.max(initial=0)),
                         largest if np.isfinite(largest) else np.inf)
    figures["beta_fixed"] = np.concatenate(entry["beta_fixed"])[:, layer]
    figures["beta_double"] = np.concatenate(entry["beta_double"])[:, layer]
    return figures


def report_saturated(totals):
    failures = 0
    worst = {"measured": 0.0, "reported": 0.0}
    lost = flipped = strong = 0
    print("Against the double-precision model without a limit on the prior term")
    print("%-5s  %-23s  %-26s  %-16s  %s" % (
        "prior", "beta of the layer", "SINR of x, fixed - double", "reported SINR", ""))
    print("%-5s  %-7s %-7s %-7s  %-8s %-7s %-9s  %-8s %-7s  %s" % (
        "on", "fixed", "double", "5 %", "layer", "others", "channel", "layer", "others",
        "clamped, sign changes"))
    for layer in range(NL):
        entry = totals["layer %d" % layer]
        figures = layer_figures(entry, layer)
        lost += figures["lost"]
        for kind in worst:
            worst[kind] = max(worst[kind], figures[kind][3])
        flipped += entry["flipped"]
        strong += entry["strong"]
        print("%-5d  %.4f  %.4f  %.4f  %+8.4f %7.4f %9.4f  %+8.4f %7.4f  %d, %d of %d" % (
            layer, np.median(figures["beta_fixed"]), np.median(figures["beta_double"]),
            np.percentile(figures["beta_double"], 5), *figures["measured"][:3], *figures["reported"][:2],
            entry["clamped"], entry["flipped"], entry["strong"]))

    # the same figures against the double model with the unit's own limit
    print("Against the double-precision model with the same limit (diagnostic)")
    print("%-5s  %-24s  %-16s  %-9s  %-9s  %s" % (
        "prior", "beta of the layer, double", "beta error", "SINR of x", "reported", "sign changes"))
    limited_flipped = limited_strong = 0
    limited_worst = {"measured": 0.0, "reported": 0.0}
    for layer in range(NL):
        entry = totals["layer %d limited" % layer]
        figures = layer_figures(entry, layer)
        for kind in limited_worst:
            limited_worst[kind] = max(limited_worst[kind], figures[kind][3])
        limited_flipped += entry["flipped"]
        limited_strong += entry["strong"]
        beta_double = figures["beta_double"]
        error = np.abs(figures["beta_fixed"] - beta_double)
        print("%-5d  %.4f  %.4f  %.4f    %.1e %6.1f %%  %+9.4f  %+9.4f  %d of %d" % (
            layer, np.median(beta_double), np.percentile(beta_double, 5), np.percentile(beta_double, 95),
            error.max(), 100 * np.max(error / beta_double), figures["measured"][0], figures["reported"][0],
            entry["flipped"], entry["strong"]))
    print("%-13s  info  worst layer %.4f dB SINR of x, %.4f dB reported, %.5f %% sign changes" % (
        "same limit", limited_worst["measured"], limited_worst["reported"],
        100 * limited_flipped / max(limited_strong, 1)))

    flagged = sum(totals["layer %d" % layer]["flagged"] for layer in range(NL))
    for kind, label in (("measured", "SINR of x"), ("reported", "reported SINR")):
        verdict = "pass" if worst[kind] <= SINR_TARGET_DB else "FAIL"
        failures += verdict == "FAIL"
        print("%-13s  %-4s  worst layer %.4f dB (target %.2f), mean over the channels" % (
            label, verdict, worst[kind], SINR_TARGET_DB))
    verdict = "pass" if lost == 0 else "FAIL"
    failures += verdict == "FAIL"
    print("%-13s  %-4s  %d channels with a clamped layer or a flagged segment (%d flagged) against none" % (
        "clamps", verdict, lost, flagged))
    fraction = flipped / max(strong, 1)
    verdict = "pass" if fraction <= FLIP_TARGET and strong > 0 else "FAIL"
    failures += verdict == "FAIL"
    print("%-13s  %-4s  %.5f %% of %d LLRs above %.0f changed sign (target %.3f %%)" % (
        "signs", verdict, 100 * fraction, strong, FLIP_MAGNITUDE, 100 * FLIP_TARGET))
    return failures


# -----------------------------------------------------------------------------
# Precoder weights
# -----------------------------------------------------------------------------

def run_batch_precoder(seed, count, args):
    rng = np.random.default_rng(seed)
    if args.layers:
        layer_counts = np.full(count, args.layers)
    else:
        layer_counts = rng.integers(1, 9, size=count)
    noise = float(stimulus.noise_variance(args.snr))
    totals = {}
    for nl in range(1, 9):
        chosen = int(np.sum(layer_counts == nl))
        if chosen == 0:
            continue
        h = stimulus.rayleigh(rng, (chosen,), nl, args.spread)
        s_re, s_im = stimulus.quantize(h)
        s = s_re + 1j * s_im
        n0_mant, n0_exp = stimulus.encode_n0(nl * noise)
        lam = n0_mant * 2.0 ** n0_exp
        front = precoder.precoder_batch(s_re, s_im, n0_mant, n0_exp)
        raw = double_model.rzf(s, np.full(chosen, lam))
        a = np.swapaxes(s.conj(), -1, -2) @ s + lam * np.eye(nl)
        diagonal_max = np.max(np.real(np.diagonal(a, axis1=-2, axis2=-1)), axis=-1) - lam
        for norm, name in ((0, "per layer"), (1, "total")):
            stage = precoder.normalize(front["z_re"], front["z_im"], front["exp"], nl, norm, front["flag"])
            fixed = double_model.downlink_sinr(s, precoder.weights_value(stage), np.full(chosen, nl * noise))
            double = double_model.downlink_sinr(s, double_model.normalize_weights(raw, norm),
                                                np.full(chosen, nl * noise))
            entry = totals.setdefault(name, {"fixed": [[] for _ in range(8)], "double": [[] for _ in range(8)],
                                             "flagged": 0, "wsat": 0, "condition": [], "lambda_ratio": [],
                                             "z_peak": 0, "channels": 0})
            with np.errstate(divide="ignore"):
                for k in range(nl):
                    entry["fixed"][k].append(10 * np.log10(fixed[:, k]))
                    entry["double"][k].append(10 * np.log10(double[:, k]))
            entry["flagged"] += int(np.sum(front["flag"] | stage["znorm"]))
            entry["wsat"] += int(np.sum(stage["wsat"]))
            entry["condition"].append(np.linalg.cond(a))
            entry["lambda_ratio"].append(lam / diagonal_max)
            entry["z_peak"] = max(entry["z_peak"], int(np.max(np.abs(front["z_re"]))), int(np.max(np.abs(front["z_im"]))))
            entry["channels"] += chosen
    return totals


def merge_precoder(totals, part):
    for name, entry in part.items():
        target = totals.setdefault(name, {"fixed": [[] for _ in range(8)], "double": [[] for _ in range(8)],
                                          "flagged": 0, "wsat": 0, "condition": [], "lambda_ratio": [],
                                          "z_peak": 0, "channels": 0})
        for k in range(8):
            target["fixed"][k].extend(entry["fixed"][k])
            target["double"][k].extend(entry["double"][k])
        for key in ("flagged", "wsat", "channels"):
            target[key] += entry[key]
        target["condition"].extend(entry["condition"])
        target["lambda_ratio"].extend(entry["lambda_ratio"])
        target["z_peak"] = max(target["z_peak"], entry["z_peak"])


def report_precoder(totals):
    failures = 0
    print("%-9s %-9s %-8s %s" % ("norm", "figure", "result", "per layer (fixed minus double, dB)"))
    for name, entry in totals.items():
        differences = []
        means = []
        lost = 0
        for k in range(8):
            if not entry["fixed"][k]:
                continue
            fixed = np.concatenate(entry["fixed"][k])
            double = np.concatenate(entry["double"][k])
            usable = np.isfinite(fixed)
            lost += int((~usable).sum())
            differences.append(fixed[usable].mean() - double[usable].mean())
            means.append(double.mean())
        worst = float(np.max(np.abs(differences)))
        verdict = "pass" if worst <= SINR_TARGET_DB else "FAIL"
        failures += verdict == "FAIL"
        print("%-9s %-9s %-8s max %.4f dB (target %.2f), double mean %.2f dB: %s" % (
            name, "SINR", verdict, worst, SINR_TARGET_DB, np.mean(means),
            " ".join("%+.4f" % value for value in differences)))
        verdict = "pass" if entry["flagged"] == 0 and lost == 0 else "FAIL"
        failures += verdict == "FAIL"
        print("%-9s %-9s %-8s %d flagged PRBs and %d layers without a finite SINR, of %d channels" % (
            name, "flags", verdict, entry["flagged"], lost, entry["channels"]))
        condition = np.concatenate(entry["condition"])
        ratio = np.concatenate(entry["lambda_ratio"])
        print("%-9s %-9s info     %d weight saturations, z up to %d, condition number of A %.1f to %.1f "
              "(median %.1f), lambda %.2e to %.2e of the largest diagonal entry of T" % (
                  name, "range", entry["wsat"], entry["z_peak"], condition.min(), condition.max(),
                  np.median(condition), ratio.min(), ratio.max()))
    return failures


def main():
    parser = argparse.ArgumentParser(description="Accuracy of the fixed-point detector against double precision.")
    parser.add_argument("--channels", type=int, default=10000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--snr", type=float, default=25.0, help="SNR per receive stream and layer, dB")
    parser.add_argument("--res", type=int, default=72, help="REs per channel, a multiple of 12")
    parser.add_argument("--qm", type=int, default=8, choices=(2, 4, 6, 8))
    parser.add_argument("--spread", type=float, default=0.0, help="per-layer gain spread, dB")
    parser.add_argument("--prior-sigma", type=float, default=2.0,
                        help="standard deviation of the Gaussian prior LLRs, natural log units")
    parser.add_argument("--floor", type=int, default=256, help="VAR_FLOOR, u2.14")
    parser.add_argument("--batch", type=int, default=250, help="channels per batch")
    parser.add_argument("--jobs", type=int, default=0, help="worker processes, 0 for one per CPU")
    parser.add_argument("--irc", action="store_true", help="interference rejection combining with a covariance")
    parser.add_argument("--interferers", type=int, default=4, help="interfering streams in IRC mode")
    parser.add_argument("--inr", type=float, default=10.0, help="power of each interferer over N0 per stream, dB")
    parser.add_argument("--lr-frac", type=int, default=irc.LR_FRAC,
                        help="fraction bits of L_R, for the error budget only")
    parser.add_argument("--v-guard", type=int, default=irc.V_GUARD,
                        help="guard bits of Whiten's scaling step, for the error budget only")
    parser.add_argument("--column-peak", type=int, default=irc.COLUMN_PEAK,
                        help="bit that Whiten's column exponents bring the peak of H to, 0 for none, "
                             "for the error budget only")
    parser.add_argument("--h-rms", type=float, default=np.log2(stimulus.H_RMS),
                        help="rms of the components of H as a power of two, in LSB; N0 and the interferers follow")
    parser.add_argument("--layers", type=int, choices=range(0, 9), metavar="0..8",
                        help="layers of an IRC run (1 to 8) or of a precoder run (0 draws 1 to 8 for each "
                             "channel), 8 when not given")
    parser.add_argument("--no-whiten-saturation", type=float, metavar="CONDITION",
                        help="in IRC mode, fail on any Whiten saturation in a segment whose condition number of R "
                             "is at most CONDITION")
    parser.add_argument("--saturation-only", action="store_true",
                        help="judge the run on --no-whiten-saturation alone, the accuracy figures for information")
    parser.add_argument("--l-frac", type=int, default=arrays.L_FRAC,
                        help="fraction bits of L in array B, for the error budget only")
    parser.add_argument("--solve-guard", type=int, default=arrays.V_GUARD,
                        help="guard bits of array B's scaling step, for the error budget only")
    parser.add_argument("--precoder", action="store_true",
                        help="downlink RZF precoder weights, both normalizations, instead of the detector")
    parser.add_argument("--saturated", action="store_true",
                        help="feedback pass only, with the priors of one layer at a time saturated, "
                             "each layer over its own --channels channels")
    args = parser.parse_args()
    if args.res % 12 or not 12 <= args.res <= 144:
        parser.error("--res must be a multiple of 12 from 12 to 144")
    if args.saturated and args.irc:
        parser.error("--saturated runs without --irc")
    if args.precoder and (args.saturated or args.irc):
        parser.error("--precoder runs without --saturated and --irc")
    if args.layers is None:
        args.layers = NL
    if args.h_rms != np.log2(stimulus.H_RMS) and not args.irc:
        parser.error("--h-rms is taken in IRC mode only")
    if args.saturation_only and args.no_whiten_saturation is None:
        parser.error("--saturation-only needs --no-whiten-saturation")
    if args.layers != NL and not (args.irc or args.precoder):
        parser.error("--layers is taken in IRC and precoder runs only")
    if args.layers == 0 and not args.precoder:
        parser.error("--layers 0 is taken in precoder runs only")
    if args.no_whiten_saturation is not None and not args.irc:
        parser.error("--no-whiten-saturation needs --irc")

    if not args.precoder:
        set_layers(args.layers)
    start = time.time()
    sizes = [min(args.batch, args.channels - first) for first in range(0, args.channels, args.batch)]
    if args.saturated:
        layers = [layer for layer in range(NL) for _ in sizes]
        sizes = sizes * NL
    else:
        layers = [None] * len(sizes)
    seeds = np.random.SeedSequence(args.seed).spawn(len(sizes))
    totals = {}
    workers = max(1, min(args.jobs or os.cpu_count() or 1, len(sizes)))
    if args.irc:
        batch, extra = run_batch_irc, []
    elif args.precoder:
        batch, extra = run_batch_precoder, []
    else:
        batch, extra = run_batch, [layers]
    if workers == 1:
        parts = [batch(*arguments) for arguments in zip(seeds, sizes, [args] * len(sizes), *extra)]
    else:
        with concurrent.futures.ProcessPoolExecutor(max_workers=workers) as pool:
            parts = list(pool.map(batch, seeds, sizes, [args] * len(sizes), *extra))
    if args.precoder:
        for part in parts:
            merge_precoder(totals, part)
        print("%d channels of 16 x %s Rayleigh, %.1f dB SNR, gain spread %.1f dB, lambda NL times the noise "
              "variance, seed %d" % (args.channels, args.layers or "1 to 8", args.snr, args.spread, args.seed))
        failures = report_precoder(totals)
        print("%.1f s, %s" % (time.time() - start, "PASS" if failures == 0 else "FAIL (%d figures)" % failures))
        return 1 if failures else 0
    for part in parts:
        merge(totals, part)
    print("%d channels of 16 x %d%s, %d-QAM, %.1f dB SNR, gain spread %.1f dB, %d REs each, prior sigma %.2f, "
          "floor %d, H at rms 2^%g, seed %d" % (args.channels, NL,
                                               " for each layer with saturated priors" if args.saturated else "",
                                               1 << args.qm, args.snr, args.spread, args.res, args.prior_sigma,
                                               args.floor, args.h_rms, args.seed))
    print("array B: L fraction bits %d, scaling guard bits %d" % (args.l_frac, args.solve_guard))
    if args.irc:
        print("IRC: %d Rayleigh interfering streams at %.1f dB over N0 each, double-precision IRC reference, "
              "L_R fraction bits %d, guard bits %d, column peak %d" % (args.interferers, args.inr, args.lr_frac,
                                                                args.v_guard, args.column_peak))
    if args.saturated:
        failures = report_saturated(totals)
    else:
        failures = report(totals, args.no_whiten_saturation, not args.saturation_only)
    print("%.1f s, %s" % (time.time() - start, "PASS" if failures == 0 else "FAIL (%d figures)" % failures))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
