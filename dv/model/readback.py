#!/usr/bin/env python3
# =============================================================================
# readback.py : re-reads vector files and checks them again
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import arrays
import irc
import thm_model
from fixedpoint import to_signed
from formats import (bytes_per_re, unpack_token, unpack_solve_token, unpack_vector, unpack_pset, pack_token,
                     pack_vector, pack_pset, unpack_cov_record, pack_wset, unpack_wset, pack_columns)


class Fields:
    """Whitespace-separated hex fields of one file, header first."""

    def __init__(self, path):
        with open(path) as handle:
            self.values = [int(text, 16) for text in handle.read().split()]
        self.position = 0
        self.count = self.next()

    def next(self):
        value = self.values[self.position]
        self.position += 1
        return value

    def take(self, count):
        return [self.next() for _ in range(count)]

    def done(self):
        return self.position == len(self.values)


def vector_pairs(words, nl):
    re = np.zeros((len(words), nl), dtype=np.int64)
    im = np.zeros((len(words), nl), dtype=np.int64)
    for row, word in enumerate(words):
        re[row], im[row] = unpack_vector(word, nl)
    return re, im


def prior_rows(words, bpr):
    return np.array([[to_signed(word >> (8 * i), 8) for i in range(bpr)] for word in words], dtype=np.int64)


# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------

def check_mfg(directory):
    inputs = Fields(os.path.join(directory, "mfg_in.txt"))
    gram = Fields(os.path.join(directory, "mfg_gram.txt"))
    hhy = Fields(os.path.join(directory, "mfg_hhy.txt"))
    errors = 0
    for _ in range(inputs.count):
        task = unpack_token(inputs.next())
        nl = task["nl"]
        chan = [inputs.take(2) for _ in range(nl + 1)]
        samples = [inputs.take(2) for _ in range(task["nre"] if task["pass"] == 0 else 0)]
        front = thm_model.array_a_task(nl, b"".join(beat.to_bytes(64, "little") for _, beat in chan),
                                       [beat.to_bytes(64, "little") for _, beat in samples])
        token, bexp, n0t = gram.take(3)
        expected = dict(task)
        expected["err"] = int(task["err"] or any(err for err, _ in chan + samples))
        errors += token != pack_token(expected) or bexp != front["bexp"] or n0t != front["n0t"]
        for i in range(nl):
            for j in range(i, nl):
                word = gram.next()
                errors += to_signed(word, 24) != front["tt_re"][i, j] or to_signed(word >> 24, 24) != front["tt_im"][i, j]
        fsat, count = hhy.take(2)
        errors += fsat != front["fsat"] or count != len(samples)
        for r in range(count):
            errors += hhy.next() != pack_vector(front["b_re"][r], front["b_im"][r])
    return errors, inputs.count, inputs.done() and gram.done() and hhy.done()


def gram_entries(fields, nl):
    tt_re = np.zeros((nl, nl), dtype=np.int64)
    tt_im = np.zeros((nl, nl), dtype=np.int64)
    for i in range(nl):
        for j in range(i, nl):
            word = fields.next()
            tt_re[i, j], tt_im[i, j] = to_signed(word, 24), to_signed(word >> 24, 24)
    return tt_re, tt_im


def check_ldl(directory):
    if os.path.exists(os.path.join(directory, "cov_in.txt")):
        return check_ldl_irc(directory)
    inputs = Fields(os.path.join(directory, "ldl_in.txt"))
    outputs = Fields(os.path.join(directory, "ldl_out.txt"))
    errors = 0
    for index in range(inputs.count):
        token, bexp, n0t, var_word = inputs.take(4)
        task = unpack_token(token)
        nl = task["nl"]
        tt_re = np.zeros((nl, nl), dtype=np.int64)
        tt_im = np.zeros((nl, nl), dtype=np.int64)
        for i in range(nl):
            for j in range(i, nl):
                word = inputs.next()
                tt_re[i, j], tt_im[i, j] = to_signed(word, 24), to_signed(word >> 24, 24)
        variance = [(var_word >> (16 * k)) & 0xFFFF for k in range(nl)] if task["pass"] else None
        front = {"tt_re": tt_re, "tt_im": tt_im, "n0t": n0t, "bexp": bexp}
        zero = np.zeros((12, nl), dtype=np.int64)
        solve, result, _, _ = thm_model.solve_task(task, front, variance, None, None, zero, zero, index % 4)
        stok = outputs.next()
        _, solve_read = unpack_solve_token(stok)
        errors += any(solve_read[name] != solve[name] for name in ("pset", "flag", "bexp", "sinrm", "sinre", "db"))
        errors += outputs.take(80) != pack_pset(result["pset"], nl)
    return errors, inputs.count, inputs.done() and outputs.done()


def check_ldl_irc(directory):
    cov_in = Fields(os.path.join(directory, "cov_in.txt"))
    cov_out = Fields(os.path.join(directory, "cov_out.txt"))
    inputs = Fields(os.path.join(directory, "ldl_in.txt"))
    outputs = Fields(os.path.join(directory, "ldl_out.txt"))
    errors = 0
    for _ in range(cov_in.count):
        token = cov_in.next()
        beats = [cov_in.take(2) for _ in range(9)]
        data = b"".join(beat.to_bytes(64, "little") for _, beat in beats)
        if any(err for err, _ in beats):
            data = bytes(len(data))
        wset = irc.covariance(*unpack_cov_record(data))
        errors += cov_out.take(2) != [token, int(wset["flag"])]
        errors += cov_out.take(137) != pack_wset(wset)
    for index in range(inputs.count):
        token, bexp, n0t, var_word, cflag = inputs.take(5)
        task = unpack_token(token)
        nl = task["nl"]
        tt_re, tt_im = gram_entries(inputs, nl)
        variance = [(var_word >> (16 * k)) & 0xFFFF for k in range(nl)] if task["pass"] else None
        result = irc.factor_task(nl, tt_re, tt_im, n0t, variance, cflag)
        stok, cflag_read = outputs.take(2)
        _, solve_read = unpack_solve_token(stok)
        solve = {"pset": index % 4, "flag": result["flag"], "bexp": bexp, "sinrm": result["sinrm"],
                 "sinre": result["sinre"], "db": result["db"]}
        errors += any(solve_read[name] != solve[name] for name in solve) or cflag_read != cflag
        errors += outputs.take(80) != pack_pset(result["pset"], nl)
    complete = all(f.done() for f in (cov_in, cov_out, inputs, outputs))
    return errors, cov_in.count + inputs.count, complete


def check_whiten(directory):
    inputs = Fields(os.path.join(directory, "whiten_in.txt"))
    outputs = Fields(os.path.join(directory, "whiten_out.txt"))
    errors = 0
    for _ in range(inputs.count):
        token = inputs.next()
        nl = unpack_token(token)["nl"]
        wset = unpack_wset(inputs.take(137))
        h_re = np.zeros((16, nl), dtype=np.int64)
        h_im = np.zeros((16, nl), dtype=np.int64)
        for k in range(nl):
            h_re[:, k], h_im[:, k] = unpack_vector(inputs.next(), 16)
        white = irc.whiten(wset, h_re, h_im)
        head = [token, int(white["kx"]), int(white["s"]), int(white["n0t"]), int(white["flag"]), int(white["xsat"])]
        errors += outputs.take(6) != head
        errors += outputs.take(nl) != pack_columns(white["x_re"], white["x_im"])
        tt_re, tt_im = gram_entries(outputs, nl)
        errors += int(np.any(np.triu(tt_re) != np.triu(white["tt_re"])) or
                      np.any(np.triu(tt_im) != np.triu(white["tt_im"])))
    return errors, inputs.count, inputs.done() and outputs.done()


def check_sub(directory):
    if os.path.exists(os.path.join(directory, "whiten_in.txt")):
        errors, count, complete = check_whiten(directory)
        more_errors, more, more_complete = check_sub_files(directory)
        return errors + more_errors, count + more, complete and more_complete
    return check_sub_files(directory)


def check_sub_files(directory):
    inputs = Fields(os.path.join(directory, "sub_in.txt"))
    outputs = Fields(os.path.join(directory, "sub_out.txt"))
    errors = 0
    for _ in range(inputs.count):
        stok = inputs.next()
        task, _ = unpack_solve_token(stok)
        nl = task["nl"]
        pset = unpack_pset(inputs.take(80), nl)
        rows = [inputs.take(2) for _ in range(task["nre"])]
        b_re, b_im = vector_pairs([hhy for hhy, _ in rows], nl)
        mu_re, mu_im = vector_pairs([mu for _, mu in rows], nl)
        if task["pass"] == 0:
            mu_re = mu_im = None
        x_re, x_im = arrays.array_b(pset, b_re, b_im, mu_re, mu_im)
        errors += outputs.next() != stok
        for r in range(task["nre"]):
            errors += outputs.next() != pack_vector(x_re[r], x_im[r])
    return errors, inputs.count, inputs.done() and outputs.done()


def check_dmp(directory):
    inputs = Fields(os.path.join(directory, "dmp_in.txt"))
    outputs = Fields(os.path.join(directory, "dmp_out.txt"))
    errors = 0
    for _ in range(inputs.count):
        stok = inputs.next()
        task, solve = unpack_solve_token(stok)
        # the token's BPR field holds BPR modulo 64, so eight layers of
        # 256-QAM read as zero bytes there
        task["bpr"] = bytes_per_re(task["qm"], task["nl"])
        rows = [inputs.take(2) for _ in range(task["nre"])]
        x_re, x_im = vector_pairs([x for x, _ in rows], task["nl"])
        priors = prior_rows([pri for _, pri in rows], task["bpr"]) if task["pass"] else None
        llr, count = thm_model.demap_task(task, solve, x_re, x_im, priors)
        token, sat = outputs.take(2)
        errors += token != stok or sat != count
        expected = prior_rows(outputs.take(task["nre"]), task["bpr"])
        errors += int(np.any(expected != llr))
    return errors, inputs.count, inputs.done() and outputs.done()


def check_map(directory):
    inputs = Fields(os.path.join(directory, "map_in.txt"))
    outputs = Fields(os.path.join(directory, "map_out.txt"))
    errors = 0
    for _ in range(inputs.count):
        token, floor, fail = inputs.take(3)
        task = unpack_token(token)
        task["bpr"] = bytes_per_re(task["qm"], task["nl"])
        out_token, var_word = outputs.take(2)
        if task["pass"] == 0:
            errors += out_token != token or var_word != 0
            continue
        priors = prior_rows(inputs.take(task["nre"]), task["bpr"])
        priors_var = priors.copy()
        expected = dict(task)
        if fail:
            offset = task["llra"] % 64
            flat = priors_var.reshape(-1)
            flat[max(0, 64 * (fail - 1) - offset):max(0, 64 * fail - offset)] = 0
            expected["err"] = 1
        mu_re, mu_im, variance = thm_model.mapper_task(task, priors, priors_var, floor)
        errors += out_token != pack_token(expected)
        errors += any(((var_word >> (16 * k)) & 0xFFFF) != variance[k] for k in range(task["nl"]))
        for r in range(task["nre"]):
            errors += outputs.next() != pack_vector(mu_re[r], mu_im[r])
    return errors, inputs.count, inputs.done() and outputs.done()


def check_top(directory):
    """Replays the register program on the memory image with the model and
    compares every expected beat and completion entry."""
    memory_fields = Fields(os.path.join(directory, "top_mem.txt"))
    program = Fields(os.path.join(directory, "top_regs.txt"))
    faults = Fields(os.path.join(directory, "top_faults.txt"))
    expected = Fields(os.path.join(directory, "top_exp.txt"))
    read_faults = []
    for _ in range(faults.count):
        kind, address = faults.take(2)
        if kind == 1:
            read_faults.append(address)
    memory = thm_model.Memory(read_faults)
    for _ in range(memory_fields.count):
        address, beat = memory_fields.take(2)
        memory.write(address, beat.to_bytes(64, "little"))

    registers = {}
    jobs = []
    tails = [0, 0]
    for _ in range(program.count):
        op, address, data = program.take(3)
        if op == 4:
            registers = {}
            jobs = []
            tails = [0, 0]
            continue
        if op != 0:
            continue
        registers[address] = data
        for ring, offset in ((0, 0x040), (1, 0x060)):
            if address == offset + 0x8:
                tails[ring] = 0
            if address == offset + 0x10:
                base = registers.get(offset + 4, 0) << 32 | registers.get(offset, 0)
                while tails[ring] != data:
                    jobs.append((ring, tails[ring], base + 128 * tails[ring]))
                    tails[ring] = (tails[ring] + 1) % registers[offset + 8]

    errors = 0
    counter = [0]
    for ring, index, address in jobs:
        job = thm_model.run_job(memory, ring, index, address, counter)
        ring_read, index_read, ntasks = expected.take(3)
        errors += (ring_read, index_read, ntasks) != (ring, index, len(job["tasks"]))
        for entry, part in zip(job["tasks"], job["parts"]):
            nbeats, part_read = expected.take(2)
            errors += nbeats != len(entry["writes"]) or part_read != part
            for write in entry["writes"]:
                errors += tuple(expected.take(3)) != write
        errors += expected.next() != job["cpl"]
    complete = all(f.done() for f in (memory_fields, program, faults, expected))
    return errors, len(jobs), complete and expected.count == len(jobs)


CHECKS = {"top": check_top, "mfg": check_mfg, "ldl": check_ldl, "sub": check_sub, "dmp": check_dmp, "map": check_map}


def main():
    parser = argparse.ArgumentParser(description="Re-read unit vector files and check them against the model.")
    parser.add_argument("unit", choices=sorted(CHECKS))
    parser.add_argument("directory")
    args = parser.parse_args()
    errors, count, complete = CHECKS[args.unit](args.directory)
    print("%s: %d transactions, %d mismatches, %s" % (
        args.unit, count, errors, "all fields read" if complete else "fields left over"))
    return 0 if errors == 0 and complete else 1


if __name__ == "__main__":
    sys.exit(main())
