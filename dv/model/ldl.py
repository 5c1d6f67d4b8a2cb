# =============================================================================
# ldl.py : LDL unit, reciprocal and SINR in dB
# =============================================================================

import math

import arrays

# Working word W is s9.19 in 29 bits. T~ and N0~ arrive in s1.22 and u1.22
# and enter W rounded once.
W_FRAC = 19
W_BITS = 29
IN_SHIFT = 22 - W_FRAC
PIVOT_THRESHOLD = 1 << (W_FRAC - 11)
P_LIMIT = (1 << (W_FRAC + 4)) - 1
LAYER_EXP_MIN = -2
LAYER_EXP_MAX = 6
PRIOR_GUARD = 4
BETA_FRAC = 21
BETA_ONE = 1 << BETA_FRAC
BETA_MIN = 1 << (BETA_FRAC - 16)
DB_PER_OCTAVE = 197283
DB_CLAMPED = -32768


# -----------------------------------------------------------------------------
# Integer operations on Python integers
# -----------------------------------------------------------------------------

def rnd(value, shift):
    if shift <= 0:
        return value << -shift if shift < 0 else value
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    limit = 1 << (width - 1)
    return max(-limit, min(limit - 1, value))


def usat(value, width):
    return max(0, min((1 << width) - 1, value))


def fits(value, width):
    limit = 1 << (width - 1)
    return -limit <= value < limit


def msb(value):
    return value.bit_length() - 1


# -----------------------------------------------------------------------------
# Reciprocal and dB tables
# -----------------------------------------------------------------------------

RECIP_TABLE = [(2 * (1 << 25) + (129 + 2 * i)) // (2 * (129 + 2 * i)) for i in range(64)]
DB_TABLE = [int(math.floor(65536 * 10 * math.log10(1 + (i + 0.5) / 64) + 0.5)) for i in range(64)]


def recip(value):
    """Mantissa r (u0.18) and exponent e with 1 / value close to r 2^(-18-e)."""
    assert value > 0
    exponent = msb(value)
    if exponent >= 17:
        mantissa = value >> (exponent - 17)
    else:
        mantissa = value << (17 - exponent)
    seed = RECIP_TABLE[(mantissa >> 11) & 63]
    error = rnd((1 << 36) - mantissa * seed, 17)
    return usat(rnd(seed * error, 18), 18), exponent


def sinr_db(mantissa, exponent):
    index = (mantissa >> 9) & 63
    return sat(rnd(DB_PER_OCTAVE * exponent + DB_TABLE[index], 8), 16)


# -----------------------------------------------------------------------------
# Complex W products, exact
# -----------------------------------------------------------------------------

def cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def cmulc(a, b):
    return cmul(a, (b[0], -b[1]))


# -----------------------------------------------------------------------------
# One task
# -----------------------------------------------------------------------------

def ldl_task(nl, tt_re, tt_im, n0t, variance=None):
    """Parameter set fields and Solve token terms of one task.

    tt_re, tt_im hold T~ (the upper triangle is used), n0t is N0~ and
    variance the u2.14 variances of a feedback task or None. Returns a dict
    with pset (dm, gm, sh, l_re, l_im, tp_re, tp_im as lists), flag,
    sinrm, sinre, db (8 entries each) and the intermediate terms."""
    n0t = int(n0t)
    t_up = [[(int(tt_re[i][j]), int(tt_im[i][j])) if j >= i else None for j in range(nl)] for i in range(nl)]
    t_w = [[(sat(rnd(t_up[i][j][0], IN_SHIFT), W_FRAC + 2), sat(rnd(t_up[i][j][1], IN_SHIFT), W_FRAC + 2))
            if j >= i else None for j in range(nl)] for i in range(nl)]

    # prior terms
    prior = []
    for k in range(nl):
        if variance is None:
            prior.append(rnd(n0t, IN_SHIFT))
            continue
        x_k = int(variance[k]) or 1
        r_k, e_k = recip(x_k)
        prior.append(min(rnd(n0t * r_k, 26 + e_k - W_FRAC), P_LIMIT))

    # matrix A, lower triangle
    a = [[None] * nl for _ in range(nl)]
    for i in range(nl):
        a[i][i] = (t_w[i][i][0] + prior[i], 0)
        for j in range(i):
            a[i][j] = (t_w[j][i][0], -t_w[j][i][1])

    # layer exponents u_k, from the diagonal of A against the largest
    # first-pass diagonal entry, so that U A U has entries of like size
    first_max = max(t_w[k][k][0] for k in range(nl)) + rnd(n0t, IN_SHIFT)
    e_first = msb(max(first_max, 1))
    layer_exp = [min((e_first - msb(max(a[k][k][0], 1))) >> 1, LAYER_EXP_MAX) for k in range(nl)]

    flag = False
    d = [0] * nl
    r = [0] * nl
    e = [0] * nl
    t = [[(0, 0)] * nl for _ in range(nl)]
    lw = [[(0, 0)] * nl for _ in range(nl)]

    # factorization, every sum exact and rounded once
    for j in range(nl):
        acc = a[j][j][0] << W_FRAC
        for k in range(j):
            acc -= t[j][k][0] * lw[j][k][0] + t[j][k][1] * lw[j][k][1]
        d[j] = sat(rnd(acc, W_FRAC), W_BITS)
        # a pivot below the threshold flags the task and is raised to it
        # before the reciprocal, which keeps e_j at 8 or more
        if d[j] < PIVOT_THRESHOLD:
            flag = True
        r[j], e[j] = recip(max(d[j], PIVOT_THRESHOLD))
        for i in range(j + 1, nl):
            acc_re, acc_im = a[i][j][0] << W_FRAC, a[i][j][1] << W_FRAC
            for k in range(j):
                p = cmulc(t[i][k], lw[j][k])
                acc_re -= p[0]
                acc_im -= p[1]
            acc_re, acc_im = rnd(acc_re, W_FRAC), rnd(acc_im, W_FRAC)
            if not (fits(acc_re, W_BITS) and fits(acc_im, W_BITS)):
                flag = True
            t[i][j] = (sat(acc_re, W_BITS), sat(acc_im, W_BITS))
            lw[i][j] = (sat(rnd(t[i][j][0] * r[j], 18 + e[j] - W_FRAC), W_BITS),
                        sat(rnd(t[i][j][1] * r[j], 18 + e[j] - W_FRAC), W_BITS))

    # L' = U L U^-1 must fit its s5.12 word
    for i in range(nl):
        for j in range(i):
            for part in lw[i][j]:
                if not fits(rnd(part, W_FRAC - arrays.L_FRAC - layer_exp[i] + layer_exp[j]), 18):
                    flag = True

    result = {"flag": int(flag), "sinrm": [0] * 8, "sinre": [0] * 8, "db": [0] * 8,
              "d": d, "prior": prior, "u": layer_exp}
    zero_set = {"l_re": [[0] * nl for _ in range(nl)], "l_im": [[0] * nl for _ in range(nl)],
                "tp_re": [[0] * nl for _ in range(nl)], "tp_im": [[0] * nl for _ in range(nl)],
                "dm": [0] * nl, "gm": [0] * nl, "sh": [0] * nl, "u": [0] * nl}
    if flag:
        result["pset"] = zero_set
        return result

    # inverse of L
    v = [[(0, 0)] * nl for _ in range(nl)]
    for k in range(nl - 1):
        for i in range(k + 1, nl):
            acc_re = -lw[i][k][0] << W_FRAC
            acc_im = -lw[i][k][1] << W_FRAC
            for m in range(k + 1, i):
                p = cmul(lw[i][m], v[m][k])
                acc_re -= p[0]
                acc_im -= p[1]
            acc_re, acc_im = rnd(acc_re, W_FRAC), rnd(acc_im, W_FRAC)
            if not (fits(acc_re, W_BITS) and fits(acc_im, W_BITS)):
                flag = True
            v[i][k] = (sat(acc_re, W_BITS), sat(acc_im, W_BITS))

    # D'^-1 = U^-2 D^-1 under one exponent, and the diagonal of A'^-1 from
    # V' = U V U^-1, without its own term first
    e_bal = [e[j] + 2 * layer_exp[j] for j in range(nl)]
    emin = min(e_bal)
    dm = [rnd(r[j], e_bal[j] - emin) for j in range(nl)]
    exp_d = W_FRAC - emin
    s_tail = []
    s_diag = []
    for k in range(nl):
        acc = 0
        for i in range(k + 1, nl):
            q = rnd(v[i][k][0] ** 2 + v[i][k][1] ** 2, W_FRAC - 2 * (layer_exp[i] - layer_exp[k]))
            if q >= 1 << (W_BITS - 1):
                flag = True
            acc += q * dm[i]
        s_tail.append(rnd(acc, 18))
        s_diag.append(s_tail[k] + 2 * dm[k])
        if s_diag[k] >= 1 << (W_BITS - 1):
            flag = True
    if flag:
        result["flag"] = 1
        result["pset"] = zero_set
        return result

    # bias and SINR, with (A^-1)_kk = 4^u_k (A'^-1)_kk and z_k = 2^u_k z'_k.
    # The pivot's own term of beta, 1 - p_k / d_k, is formed from the
    # smaller of p_k and d_k - p_k, so that the error of r_k scales the
    # smaller part. For a layer whose prior is nearly certain, p_k / d_k
    # comes close to 1.
    gm = [0] * nl
    sh = [0] * nl
    beta = []
    for k in range(nl):
        if 2 * prior[k] <= d[k]:
            own = BETA_ONE - rnd(prior[k] * r[k], e[k] + 18 - BETA_FRAC)
        else:
            own = rnd((d[k] - prior[k]) * r[k], e[k] + 18 - BETA_FRAC)
        prior_bal = prior[k] << (2 * layer_exp[k] + PRIOR_GUARD)
        beta_k = own - rnd(prior_bal * s_tail[k], W_FRAC + emin + PRIOR_GUARD - BETA_FRAC)
        beta.append(beta_k)
        if beta_k < BETA_MIN:
            result["db"][k] = DB_CLAMPED
            continue
        rb, eb = recip(beta_k)
        shift = eb - (BETA_FRAC - 19) - exp_d - layer_exp[k] + arrays.V_GUARD
        if shift >= 0:
            gm[k], sh[k] = rb, shift
        else:
            gm[k], sh[k] = (1 << 18) - 1, 0
        den = n0t * s_diag[k]
        if den == 0:
            mantissa, exponent = 1 << 15, 20
        else:
            rd, ed = recip(den)
            product = beta_k * rd
            n = msb(product)
            mantissa = rnd(product, n - 15)
            if mantissa == 1 << 16:
                mantissa = 1 << 15
                n += 1
            exponent = n + emin - (BETA_FRAC - 4) - ed - 2 * layer_exp[k]
            if exponent >= 20:
                mantissa, exponent = 1 << 15, 20
        result["sinrm"][k] = mantissa
        result["sinre"][k] = exponent
        result["db"][k] = sinr_db(mantissa, exponent)

    # parameter set
    result["pset"] = {
        "l_re": [[sat(rnd(lw[i][j][0], W_FRAC - arrays.L_FRAC - layer_exp[i] + layer_exp[j]), 18) if j < i else 0
                  for j in range(nl)] for i in range(nl)],
        "l_im": [[sat(rnd(lw[i][j][1], W_FRAC - arrays.L_FRAC - layer_exp[i] + layer_exp[j]), 18) if j < i else 0
                  for j in range(nl)] for i in range(nl)],
        "tp_re": [[sat(rnd(t_w[i][j][0], W_FRAC - 16), 18) if j >= i else 0 for j in range(nl)] for i in range(nl)],
        "tp_im": [[sat(rnd(t_w[i][j][1], W_FRAC - 16), 18) if j >= i else 0 for j in range(nl)] for i in range(nl)],
        "dm": dm, "gm": gm, "sh": sh, "u": layer_exp,
    }
    result.update({"s_diag": s_diag, "s_tail": s_tail, "emin": emin, "exp_d": exp_d, "beta": beta, "v": v})
    return result
