# =============================================================================
# formats.py : token, parameter set and vector packing
# =============================================================================

import numpy as np

from fixedpoint import to_unsigned, to_signed

# -----------------------------------------------------------------------------
# Task token and Solve token fields: (low bit, width)
# -----------------------------------------------------------------------------

TOKEN_FIELDS = {
    "ctx":   (0, 2),
    "pass":  (2, 1),
    "first": (3, 1),
    "last":  (4, 1),
    "err":   (5, 1),
    "occ":   (6, 2),
    "prb":   (8, 9),
    "nl":    (17, 4),
    "nsym":  (21, 4),
    "nre":   (25, 8),
    "qm":    (33, 16),
    "bpr":   (49, 6),
    "seq":   (55, 16),
    "mfa":   (71, 40),
    "llra":  (111, 40),
    "sta":   (151, 40),
    "irc":   (191, 1),
    "rank":  (192, 4),
    "prec":  (196, 1),
    "norm":  (197, 1),
}
TOKEN_BITS = 198

SOLVE_FIELDS = {
    "pset":  (198, 2),
    "flag":  (200, 1),
    "bexp":  (521, 6),
    "cflag": (527, 1),
    "rsc":   (528, 5),
    "znorm": (533, 1),
    "wsat":  (534, 16),
}
SINRM_LOW = 201
SINRE_LOW = 329
DB_LOW = 393
SOLVE_BITS = 550

QM_BITS = (2, 4, 6, 8)


def bytes_per_re(qm_codes, nl):
    return sum(QM_BITS[(qm_codes >> (2 * layer)) & 3] for layer in range(nl))


def pack_token(task):
    word = 0
    for name, (low, width) in TOKEN_FIELDS.items():
        word |= to_unsigned(task.get(name, 0), width) << low
    return word


def unpack_token(word):
    return {name: (word >> low) & ((1 << width) - 1) for name, (low, width) in TOKEN_FIELDS.items()}


def pack_solve_token(task, solve):
    word = pack_token(task)
    for name, (low, width) in SOLVE_FIELDS.items():
        word |= to_unsigned(solve.get(name, 0), width) << low
    for layer in range(8):
        word |= to_unsigned(solve["sinrm"][layer], 16) << (SINRM_LOW + 16 * layer)
        word |= to_unsigned(solve["sinre"][layer], 8) << (SINRE_LOW + 8 * layer)
        word |= to_unsigned(solve["db"][layer], 16) << (DB_LOW + 16 * layer)
    return word


def unpack_solve_token(word):
    task = unpack_token(word)
    solve = {name: (word >> low) & ((1 << width) - 1) for name, (low, width) in SOLVE_FIELDS.items()}
    solve["sinrm"] = [(word >> (SINRM_LOW + 16 * layer)) & 0xFFFF for layer in range(8)]
    solve["sinre"] = [to_signed(word >> (SINRE_LOW + 8 * layer), 8) for layer in range(8)]
    solve["db"] = [to_signed(word >> (DB_LOW + 16 * layer), 16) for layer in range(8)]
    return task, solve


# -----------------------------------------------------------------------------
# Complex vectors
# -----------------------------------------------------------------------------

def pack_complex(re, im):
    return to_unsigned(re, 16) | (to_unsigned(im, 16) << 16)


def pack_vector(re, im):
    """One RE of up to 8 layers, layer l at bits 32l + 31 to 32l."""
    word = 0
    for layer in range(len(re)):
        word |= pack_complex(re[layer], im[layer]) << (32 * layer)
    return word


def unpack_vector(word, count=8):
    re = np.array([to_signed(word >> (32 * k), 16) for k in range(count)], dtype=np.int64)
    im = np.array([to_signed(word >> (32 * k + 16), 16) for k in range(count)], dtype=np.int64)
    return re, im


# -----------------------------------------------------------------------------
# Parameter set
# -----------------------------------------------------------------------------

def upper_index(i, j):
    return 8 * i - i * (i - 1) // 2 + (j - i)


def pack_pset(pset, nl):
    words = [0] * 80
    for i in range(nl):
        for j in range(i):
            words[i * (i - 1) // 2 + j] = (to_unsigned(pset["l_re"][i][j], 18) |
                                           to_unsigned(pset["l_im"][i][j], 18) << 18)
    for k in range(nl):
        words[28 + k] = to_unsigned(pset["dm"][k], 18) | to_unsigned(pset["u"][k], 4) << 18
        words[36 + k] = to_unsigned(pset["gm"][k], 18) | to_unsigned(pset["sh"][k], 6) << 18
    for i in range(nl):
        for j in range(i, nl):
            words[44 + upper_index(i, j)] = (to_unsigned(pset["tp_re"][i][j], 18) |
                                             to_unsigned(pset["tp_im"][i][j], 18) << 18)
    return words


def unpack_pset(words, nl):
    pset = {name: np.zeros((nl, nl), dtype=np.int64) for name in ("l_re", "l_im", "tp_re", "tp_im")}
    for name in ("dm", "gm", "sh", "u"):
        pset[name] = np.zeros(nl, dtype=np.int64)
    for i in range(nl):
        for j in range(i):
            word = words[i * (i - 1) // 2 + j]
            pset["l_re"][i, j] = to_signed(word, 18)
            pset["l_im"][i, j] = to_signed(word >> 18, 18)
    for k in range(nl):
        pset["dm"][k] = words[28 + k] & 0x3FFFF
        pset["u"][k] = to_signed(words[28 + k] >> 18, 4)
        pset["gm"][k] = words[36 + k] & 0x3FFFF
        pset["sh"][k] = (words[36 + k] >> 18) & 0x3F
    for i in range(nl):
        for j in range(i, nl):
            word = words[44 + upper_index(i, j)]
            pset["tp_re"][i, j] = to_signed(word, 18)
            pset["tp_im"][i, j] = to_signed(word >> 18, 18)
    return pset


# -----------------------------------------------------------------------------
# IRC records
# -----------------------------------------------------------------------------

COV_OFFSET = 576
COV_BYTES = 576
COV_EXP_BYTE = 544
WHITE_BYTES = 384
WHITE_N0_BYTE = 288
WHITE_EXP_BYTE = 292


def cov_entries(n=16):
    return [(i, j) for i in range(n) for j in range(i, n)]


def pack_cov_record(r_re, r_im, r_exp):
    """R's half of a channel record (576 bytes)."""
    data = bytearray(COV_BYTES)
    for position, (i, j) in enumerate(cov_entries()):
        word = pack_complex(r_re[i][j], 0 if i == j else r_im[i][j])
        data[4 * position:4 * position + 4] = word.to_bytes(4, "little")
    data[COV_EXP_BYTE:COV_EXP_BYTE + 4] = (int(r_exp) & 0x1F).to_bytes(4, "little")
    return bytes(data)


def unpack_cov_record(data):
    r_re = np.zeros((16, 16), dtype=np.int64)
    r_im = np.zeros((16, 16), dtype=np.int64)
    for position, (i, j) in enumerate(cov_entries()):
        word = int.from_bytes(data[4 * position:4 * position + 4], "little")
        r_re[i, j] = to_signed(word, 16)
        r_im[i, j] = 0 if i == j else to_signed(word >> 16, 16)
    r_exp = int.from_bytes(data[COV_EXP_BYTE:COV_EXP_BYTE + 4], "little") & 0x1F
    return r_re, r_im, r_exp


def pack_white_record(tt_re, tt_im, n0t, bexp, flag, nl):
    """Whitened Gram record of the matched-filter store (384 bytes)."""
    data = bytearray(WHITE_BYTES)
    for i in range(nl):
        for j in range(i, nl):
            offset = 8 * upper_index(i, j)
            data[offset:offset + 4] = to_unsigned(tt_re[i][j], 32).to_bytes(4, "little")
            data[offset + 4:offset + 8] = to_unsigned(tt_im[i][j], 32).to_bytes(4, "little")
    data[WHITE_N0_BYTE:WHITE_N0_BYTE + 4] = (int(n0t) & 0xFFFFFF).to_bytes(4, "little")
    data[WHITE_EXP_BYTE:WHITE_EXP_BYTE + 4] = ((int(bexp) & 0x3F) | int(bool(flag)) << 8).to_bytes(4, "little")
    return bytes(data)


def unpack_white_record(data, nl):
    tt_re = np.zeros((nl, nl), dtype=np.int64)
    tt_im = np.zeros((nl, nl), dtype=np.int64)
    for i in range(nl):
        for j in range(i, nl):
            offset = 8 * upper_index(i, j)
            tt_re[i, j] = to_signed(int.from_bytes(data[offset:offset + 4], "little"), 32)
            tt_im[i, j] = to_signed(int.from_bytes(data[offset + 4:offset + 8], "little"), 32)
    n0t = int.from_bytes(data[WHITE_N0_BYTE:WHITE_N0_BYTE + 4], "little") & 0xFFFFFF
    word = int.from_bytes(data[WHITE_EXP_BYTE:WHITE_EXP_BYTE + 4], "little")
    return tt_re, tt_im, n0t, word & 0x3F, (word >> 8) & 1


def pack_wset(wset):
    """Whitening set words, addresses 0 to 136."""
    words = [0] * 137
    for i in range(16):
        for j in range(i):
            words[i * (i - 1) // 2 + j] = (to_unsigned(wset["lr_re"][i][j], 18) |
                                           to_unsigned(wset["lr_im"][i][j], 18) << 18)
    for j in range(16):
        words[120 + j] = to_unsigned(wset["dm"][j], 18)
    words[136] = int(wset["kx"]) | int(wset["xsh"]) << 6 | int(bool(wset["flag"])) << 10
    return words


def unpack_wset(words):
    wset = {"lr_re": np.zeros((16, 16), dtype=np.int64), "lr_im": np.zeros((16, 16), dtype=np.int64)}
    for i in range(16):
        for j in range(i):
            word = words[i * (i - 1) // 2 + j]
            wset["lr_re"][i, j] = to_signed(word, 18)
            wset["lr_im"][i, j] = to_signed(word >> 18, 18)
    wset["dm"] = np.array([words[120 + j] & 0x3FFFF for j in range(16)], dtype=np.int64)
    wset["kx"] = np.int64(words[136] & 0x3F)
    wset["xsh"] = np.int64((words[136] >> 6) & 0xF)
    wset["flag"] = np.bool_((words[136] >> 10) & 1)
    return wset


def pack_columns(re, im):
    """Columns (16, NL) as NL words of 16 streams, stream n in bits 32n + 31
    to 32n."""
    return [pack_vector(re[:, k], im[:, k]) for k in range(re.shape[1])]
