# =============================================================================
# values.py : value rules of the soft-combining buffer
# =============================================================================

import numpy as np

# -----------------------------------------------------------------------------
# Widths and limits
# -----------------------------------------------------------------------------
SOFT_MIN = -32
VALUE_MIN = -31
SUM_LIMIT = 127
OUTPUT_LIMIT = 31
SHIFT_MAX = 3

LANES = 8
LANE_VALUE_MASK = 0x3F
CODE_BITS = 4
CODE_MASK = 0xF
SIGN_FLAG = 0x8
LEVEL_MASK = 0x7
TABLE_VALUE_MASK = 0x7F

HALF_BITS = 16
HALF_MASK = 0xFFFF
PARITY_LOW_BIT = 32
PARITY_HIGH_BIT = 33
WORD_BITS = 34

# -----------------------------------------------------------------------------
# Default quantizer table
# -----------------------------------------------------------------------------
# A Lloyd design on stored sums of one to three copies near the loss run's
# points, trimmed by a search on that run with seeds other than its default.
DEFAULT_THRESHOLDS = (4, 7, 11, 15, 21, 29, 43)
DEFAULT_LEVELS = (1, 5, 8, 12, 17, 25, 33, 50)


# -----------------------------------------------------------------------------
# Lane values
# -----------------------------------------------------------------------------
def lane_value(lane):
    """Signed 6-bit value in bits [5:0] of an 8-bit lane."""
    value = np.asarray(lane, dtype=np.int64) & LANE_VALUE_MASK
    return np.where(value & 0x20, value - 0x40, value)


def lane_byte(value):
    """Lane of an output value, bits [7:6] zero."""
    return np.asarray(value, dtype=np.int64) & LANE_VALUE_MASK


def clamp_input(value):
    return np.maximum(np.asarray(value, dtype=np.int64), VALUE_MIN)


def combine(stored, value):
    """Sum of a decompressed value and a new input value, clipped to +-127."""
    total = np.asarray(stored, dtype=np.int64) + clamp_input(value)
    return np.clip(total, -SUM_LIMIT, SUM_LIMIT)


def output_value(total, shift):
    """Output value of a sum, rounded half up in magnitude and saturated."""
    total = np.asarray(total, dtype=np.int64)
    half = (1 << shift) >> 1
    magnitude = np.minimum(OUTPUT_LIMIT, (np.abs(total) + half) >> shift)
    return np.where(total < 0, -magnitude, magnitude)


# -----------------------------------------------------------------------------
# Compression
# -----------------------------------------------------------------------------
def compress(total, thresholds=DEFAULT_THRESHOLDS):
    """4-bit code of a value, sign in bit 3 and level in bits [2:0].

    The level counts the thresholds at or below the magnitude, so a table that
    is not monotonic still gives one defined code.
    """
    total = np.asarray(total, dtype=np.int64)
    thresholds = np.asarray(thresholds, dtype=np.int64)
    level = (np.abs(total)[..., None] >= thresholds).sum(axis=-1)
    return np.where(total < 0, SIGN_FLAG, 0) | level


def decompress(code, levels=DEFAULT_LEVELS):
    code = np.asarray(code, dtype=np.int64)
    magnitude = np.asarray(levels, dtype=np.int64)[code & LEVEL_MASK]
    return np.where(code & SIGN_FLAG, -magnitude, magnitude)


# -----------------------------------------------------------------------------
# Memory words
# -----------------------------------------------------------------------------
def half_parity(value):
    """Even parity bit of the low 16 bits of each value."""
    return np.bitwise_count(np.asarray(value, dtype=np.int64) & HALF_MASK).astype(np.int64) & 1


def pack_word(codes):
    """34-bit word of 8 codes (last axis), lane j in bits [4j+3:4j], with parity."""
    codes = np.asarray(codes, dtype=np.int64) & CODE_MASK
    shifts = CODE_BITS * np.arange(LANES, dtype=np.int64)
    data = (codes << shifts).sum(axis=-1)
    low = half_parity(data)
    high = half_parity(data >> HALF_BITS)
    return data | (low << PARITY_LOW_BIT) | (high << PARITY_HIGH_BIT)


def word_codes(word):
    """The 8 codes of each word, on a new last axis."""
    word = np.asarray(word, dtype=np.int64)
    shifts = CODE_BITS * np.arange(LANES, dtype=np.int64)
    return (word[..., None] >> shifts) & CODE_MASK


def word_halves_ok(word):
    """Parity check of the low and high halves, on a new last axis of two."""
    word = np.asarray(word, dtype=np.int64)
    low = half_parity(word) ^ ((word >> PARITY_LOW_BIT) & 1)
    high = half_parity(word >> HALF_BITS) ^ ((word >> PARITY_HIGH_BIT) & 1)
    return np.stack([low == 0, high == 0], axis=-1)
