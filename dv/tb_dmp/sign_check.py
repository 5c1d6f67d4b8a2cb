#!/usr/bin/env python3
# =============================================================================
# sign_check.py : demapper LLR signs against py3gpp constellations
# =============================================================================
"""Compare the signs of the LLRs that tb_dmp dumped (+DUMP=FILE) with a
floating-point max-log demapper built on py3gpp's NR constellations, and,
for QPSK and 16-QAM on the first pass, with py3gpp's own soft demapper.
LLRs whose reference magnitude is below the margin are not compared."""

import argparse
import itertools
import os
import sys

import numpy as np
from py3gpp import nrSymbolDemodulate, nrSymbolModulate

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
from formats import SINRE_LOW, SINRM_LOW, SOLVE_FIELDS, TOKEN_FIELDS  # noqa: E402

MOD_NAME = {2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}

# Token fields
PASS_BIT = TOKEN_FIELDS["pass"][0]
NL_LO, NL_W = TOKEN_FIELDS["nl"]
NRE_LO, NRE_W = TOKEN_FIELDS["nre"]
QM_LO, QM_W = TOKEN_FIELDS["qm"]
FLAG_BIT = SOLVE_FIELDS["flag"][0]
SINRM_LO = SINRM_LOW
SINRE_LO = SINRE_LOW

# Largest SINR that the demapper uses, 65,535 2^-3
SINR_LIMIT = 65535 * 2.0 ** -3


def field(value, lo, width):
    return (value >> lo) & ((1 << width) - 1)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def constellation(qm):
    bits = np.array(list(itertools.product((0, 1), repeat=qm)), dtype=int)
    points = np.array(nrSymbolModulate(bits.reshape(-1), MOD_NAME[qm].lower()))
    return bits, points


def maxlog(x, sinr, prior, bits, points):
    """Extrinsic max-log LLRs (nats) of one symbol with priors in nats."""
    metric = -sinr * np.abs(x - points) ** 2 + 0.5 * ((1 - 2 * bits) * prior).sum(axis=1)
    out = np.empty(bits.shape[1])
    for i in range(bits.shape[1]):
        out[i] = metric[bits[:, i] == 0].max() - metric[bits[:, i] == 1].max() - prior[i]
    return out


def read_tasks(path):
    with open(path) as handle:
        words = handle.read().split()
    pos = 1
    tasks = []
    for _ in range(int(words[0], 16)):
        tok = int(words[pos], 16)
        pos += 1
        nl = field(tok, NL_LO, NL_W)
        qms = [2 * (field(tok, QM_LO + 2 * l, 2) + 1) for l in range(nl)]
        res = []
        for _ in range(field(tok, NRE_LO, NRE_W)):
            res.append((int(words[pos], 16), int(words[pos + 1], 16)))
            pos += 2
        tasks.append((tok, qms, res))
    return tasks


def read_dump(path):
    dump = {}
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            dump[int(parts[0])] = [signed(int(b, 16), 8) for b in parts[2:]]
    return dump


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--vec", required=True, help="folder with dmp_in.txt")
    parser.add_argument("--dump", required=True, help="LLR dump of tb_dmp")
    parser.add_argument("--margin", type=float, default=0.5, help="nats")
    args = parser.parse_args()

    tasks = read_tasks(os.path.join(args.vec, "dmp_in.txt"))
    dump = read_dump(args.dump)
    tables = {qm: constellation(qm) for qm in MOD_NAME}
    compared = 0
    wrong = 0
    lib_compared = 0
    lib_wrong = 0
    for index, (tok, qms, res) in enumerate(tasks):
        if (tok >> FLAG_BIT) & 1:
            continue
        if index not in dump:
            print("task %d missing from the dump" % index)
            wrong += 1
            continue
        llr = dump[index]
        feedback = (tok >> PASS_BIT) & 1
        bpr = sum(qms)
        for r, (xword, pword) in enumerate(res):
            start = 0
            for layer, qm in enumerate(qms):
                mant = field(tok, SINRM_LO + 16 * layer, 16)
                expo = signed(field(tok, SINRE_LO + 8 * layer, 8), 8)
                sinr = min(mant * 2.0 ** (expo - 15), SINR_LIMIT)
                xr = signed(field(xword, 32 * layer, 16), 16) / 8192.0
                xi = signed(field(xword, 32 * layer + 16, 16), 16) / 8192.0
                x = complex(xr, xi)
                prior = np.array([signed(field(pword, 8 * (start + i), 8), 8) / 4.0 for i in range(qm)])
                if not feedback:
                    prior[:] = 0.0
                got = np.array(llr[r * bpr + start:r * bpr + start + qm])
                ref = maxlog(x, sinr, prior, *tables[qm])
                mask = np.abs(ref) > args.margin
                compared += int(mask.sum())
                bad = mask & (np.sign(ref) != np.sign(got))
                wrong += int(bad.sum())
                if bad.any() and wrong <= 10:
                    print("task %d RE %d layer %d: got %s, reference %s" %
                          (index, r, layer, got.tolist(), np.round(4 * ref, 1).tolist()))
                if not feedback and qm <= 4 and sinr > 0:
                    lib = np.array(nrSymbolDemodulate(np.array([x]), MOD_NAME[qm], 1.0 / sinr))
                    lib_mask = np.abs(ref) > args.margin
                    lib_compared += int(lib_mask.sum())
                    lib_wrong += int((lib_mask & (np.sign(lib) != np.sign(got))).sum())
                start += qm
    print("signs: %d LLRs compared with the max-log reference, %d differ" % (compared, wrong))
    print("signs: %d LLRs compared with nrSymbolDemodulate, %d differ" % (lib_compared, lib_wrong))
    passed = compared + lib_compared - wrong - lib_wrong
    print("%d passed, %d failed" % (passed, wrong + lib_wrong))
    return 1 if (wrong + lib_wrong) or compared == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
