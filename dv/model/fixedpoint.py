# =============================================================================
# fixedpoint.py : integer rounding, shifts and saturation
# =============================================================================

import numpy as np


def as_int(value):
    return np.asarray(value, dtype=np.int64)


def rnd(value, shift):
    value = as_int(value)
    shift = as_int(shift)
    half = np.where(shift > 0, np.left_shift(np.int64(1), np.maximum(shift - 1, 0)), 0)
    return np.right_shift(value + half, shift)


def shl(value, shift):
    value = as_int(value)
    shift = as_int(shift)
    up = np.left_shift(value, np.maximum(shift, 0))
    down = rnd(value, np.maximum(-shift, 0))
    return np.where(shift >= 0, up, down)


def sat(value, width):
    limit = 1 << (width - 1)
    return np.clip(as_int(value), -limit, limit - 1)


def usat(value, width):
    return np.clip(as_int(value), 0, (1 << width) - 1)


def is_sat(value, width):
    limit = 1 << (width - 1)
    value = as_int(value)
    return (value < -limit) | (value > limit - 1)


def msb(value):
    # the float estimate can round up near a power of two, so it is corrected
    value = as_int(value)
    _, exponent = np.frexp(value.astype(np.float64))
    exponent = np.clip(exponent.astype(np.int64) - 1, 0, 62)
    exponent = np.where(np.right_shift(value, exponent) == 0, exponent - 1, exponent)
    exponent = np.where(np.right_shift(value, np.minimum(exponent + 1, 62)) > 0, exponent + 1, exponent)
    return np.where(value > 0, exponent, 0).astype(np.int64)


def to_unsigned(value, width):
    return int(value) & ((1 << width) - 1)


def to_signed(value, width):
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


def hexfield(value, width):
    digits = (width + 3) // 4
    return format(to_unsigned(value, width), "0%dx" % digits)
