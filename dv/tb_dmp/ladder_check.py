#!/usr/bin/env python3
# =============================================================================
# ladder_check.py : demapper LLRs along rising layer SINRs
# =============================================================================
"""Compare the LLRs that tb_dmp dumped (+DUMP=FILE) for layer symbols of
equal Qm, x and priors across their layer SINRs, without the expected
file. LLRs above the SINR limit must equal those at it, equal SINRs must
give equal LLRs, and without priors no LLR magnitude may fall as the SINR
rises. Flagged tasks must give zero LLRs."""

import argparse
import os
import sys
from collections import defaultdict

import numpy as np

from sign_check import (FLAG_BIT, PASS_BIT, SINRE_LO, SINRM_LO, field, read_dump, read_tasks,
                        signed)

LIMIT_MANTISSA = 65535
LIMIT_EXPONENT = 12
SINR_LIMIT = LIMIT_MANTISSA * 2.0 ** (LIMIT_EXPONENT - 15)
LLR_MAX = 127
REPORT_MAX = 10


class Findings:
    def __init__(self):
        self.count = 0

    def add(self, text):
        self.count += 1
        if self.count <= REPORT_MAX:
            print(text)


def describe(cell):
    task, re_index, layer, mantissa, exponent = cell
    return "task %d RE %d layer %d (M %d, e %d)" % (task, re_index, layer, mantissa, exponent)


# -----------------------------------------------------------------------------
# Symbols grouped by Qm, x and priors
# -----------------------------------------------------------------------------

def collect(tasks, dump, findings):
    groups = defaultdict(list)
    flagged = 0
    for index, (tok, qms, res) in enumerate(tasks):
        bpr = sum(qms)
        llr = dump.get(index)
        if llr is None or len(llr) != bpr * len(res):
            findings.add("task %d: %s in the dump" %
                         (index, "missing" if llr is None else "%d bytes, expected %d" % (len(llr), bpr * len(res))))
            continue
        if (tok >> FLAG_BIT) & 1:
            flagged += 1
            if any(llr):
                findings.add("task %d: flagged, but LLRs %s" % (index, [b for b in llr if b][:8]))
            continue
        feedback = (tok >> PASS_BIT) & 1
        for re_index, (xword, pword) in enumerate(res):
            start = 0
            for layer, qm in enumerate(qms):
                mantissa = field(tok, SINRM_LO + 16 * layer, 16)
                exponent = signed(field(tok, SINRE_LO + 8 * layer, 8), 8)
                x_re = signed(field(xword, 32 * layer, 16), 16)
                x_im = signed(field(xword, 32 * layer + 16, 16), 16)
                if feedback:
                    prior = tuple(signed(field(pword, 8 * (start + i), 8), 8) for i in range(qm))
                else:
                    prior = (0,) * qm
                base = re_index * bpr + start
                groups[(qm, x_re, x_im, prior)].append(
                    (mantissa * 2.0 ** (exponent - 15), (index, re_index, layer, mantissa, exponent),
                     llr[base:base + qm]))
                start += qm
    return groups, flagged


# -----------------------------------------------------------------------------
# Properties of one group
# -----------------------------------------------------------------------------

def check_limit(key, cells, findings, tally):
    """LLRs above the limit against those at it, and equal SINRs."""
    reference = [c for c in cells if c[1][3] == LIMIT_MANTISSA and c[1][4] == LIMIT_EXPONENT]
    above = [c for c in cells if c[0] > SINR_LIMIT]
    if above and not reference:
        findings.add("%s: x (%d, %d), no symbol at the limit to compare with" % (describe(above[0][1]),
                                                                                  key[1], key[2]))
        return
    for sinr, cell, llr in above:
        expected = reference[0][2]
        inside = [0 < abs(v) < LLR_MAX for v in expected]
        tally["above"] += sum(inside)
        if llr != expected:
            findings.add("%s, Qm %d, x (%d, %d), priors %s: LLRs %s, expected %s as at the limit (%s)" %
                         (describe(cell), key[0], key[1], key[2], list(key[3]), llr, expected,
                          describe(reference[0][1])))
    by_sinr = defaultdict(list)
    for sinr, cell, llr in cells:
        by_sinr[sinr].append((cell, llr))
    for sinr, same in by_sinr.items():
        for cell, llr in same[1:]:
            tally["equal"] += 1
            if llr != same[0][1]:
                findings.add("%s, Qm %d, x (%d, %d): LLRs %s, expected %s as at the same SINR (%s)" %
                             (describe(cell), key[0], key[1], key[2], llr, same[0][1], describe(same[0][0])))


def check_rising(key, cells, findings, tally):
    """Without priors, no LLR magnitude falls as the SINR rises. Between
    SINRs used less than a factor of two apart, the roundings of the
    per-layer terms and of the output can take it down by one LSB. With
    priors the extrinsic max-log LLR itself can fall, so it is not
    checked."""
    cells = sorted(cells, key=lambda c: c[0])
    sinr = np.array([c[0] for c in cells])
    used = np.minimum(sinr, SINR_LIMIT)
    size = np.abs(np.array([c[2] for c in cells]))
    later = sinr[None, :] > sinr[:, None]
    slack = np.where(used[None, :] >= 2 * used[:, None], 0, 1)
    fall = later[:, :, None] & (size[None, :, :] < size[:, None, :] - slack[:, :, None])
    tally["pairs"] += int(later.sum())
    for low, high, bit in np.argwhere(fall):
        findings.add("%s, Qm %d, x (%d, %d), bit %d: LLR %d at SINR %.3f, below %d at SINR %.3f (%s)" %
                     (describe(cells[high][1]), key[0], key[1], key[2], bit, cells[high][2][bit], sinr[high],
                      cells[low][2][bit], sinr[low], describe(cells[low][1])))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--vec", required=True, help="folder with dmp_in.txt")
    parser.add_argument("--dump", required=True, help="LLR dump of tb_dmp")
    args = parser.parse_args()

    if not os.path.exists(args.dump):
        print("no dump at %s" % args.dump)
        return 1
    tasks = read_tasks(os.path.join(args.vec, "dmp_in.txt"))
    dump = read_dump(args.dump)
    findings = Findings()
    groups, flagged = collect(tasks, dump, findings)
    tally = {"above": 0, "equal": 0, "pairs": 0}
    for key, cells in groups.items():
        check_limit(key, cells, findings, tally)
        if not any(key[3]):
            check_rising(key, cells, findings, tally)

    print("ladder: %d tasks, %d flagged, %d symbol groups" % (len(tasks), flagged, len(groups)))
    print("ladder: %d LLRs inside the byte compared above the limit, %d symbols at an equal SINR, "
          "%d rising pairs without priors" % (tally["above"], tally["equal"], tally["pairs"]))
    if tally["above"] == 0 or tally["pairs"] == 0:
        findings.add("ladder: nothing to compare")
    print("ladder: %d failed" % findings.count)
    return 1 if findings.count else 0


if __name__ == "__main__":
    sys.exit(main())
