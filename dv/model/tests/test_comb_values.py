# =============================================================================
# test_comb_values.py : soft-combining buffer value rules
# =============================================================================

import numpy as np
import pytest

from model.comb import values

# Worked cases use this table so they hold whatever the default becomes
THRESHOLDS = (2, 4, 8, 16, 32, 64, 100)
LEVELS = (0, 3, 6, 12, 24, 48, 80, 120)


# -----------------------------------------------------------------------------
# Input clamp and combining
# -----------------------------------------------------------------------------
def test_clamp_raises_only_minus_32():
    assert values.clamp_input([-32, -31, -1, 0, 31]).tolist() == [-31, -31, -1, 0, 31]


def test_lane_value_reads_bits_5_to_0():
    assert values.lane_value([0x20, 0xE0, 0x1F, 0x3F, 0xC0]).tolist() == [-32, -32, 31, -1, 0]


@pytest.mark.parametrize(
    "stored, value, expected",
    [
        (100, 26, 126),
        (100, 27, 127),
        (127, 31, 127),
        (120, 31, 127),
        (-96, -31, -127),
        (-96, -32, -127),
        (-97, -32, -127),
        (-127, -32, -127),
        (-127, 31, -96),
        (5, -32, -26),
        (0, 0, 0),
    ],
)
def test_combine_clamps_input_and_clips_sum(stored, value, expected):
    assert int(values.combine(stored, value)) == expected


# -----------------------------------------------------------------------------
# Compression
# -----------------------------------------------------------------------------
@pytest.mark.parametrize(
    "total, code",
    [
        (0, 0x0),
        (1, 0x0),
        (-1, 0x8),
        (2, 0x1),
        (-2, 0x9),
        (15, 0x3),
        (16, 0x4),
        (-16, 0xC),
        (63, 0x5),
        (64, 0x6),
        (99, 0x6),
        (100, 0x7),
        (127, 0x7),
        (-127, 0xF),
    ],
)
def test_compress_counts_thresholds_at_or_below(total, code):
    assert int(values.compress(total, THRESHOLDS)) == code


@pytest.mark.parametrize(
    "code, expected",
    [(0x0, 0), (0x8, 0), (0x3, 12), (0xB, -12), (0x7, 120), (0xF, -120), (0x9, -3)],
)
def test_decompress_negates_with_sign_bit(code, expected):
    assert int(values.decompress(code, LEVELS)) == expected


def test_non_monotonic_table():
    thresholds = (0, 50, 10, 127, 10, 90, 3)
    levels = (127, 0, 90, 5, 64, 1, 33, 7)
    totals = [0, -2, 3, 9, -10, 49, 50, 89, 90, -126, 127]
    levels_expected = [1, 1, 2, 2, 4, 4, 5, 5, 6, 6, 7]
    codes = values.compress(totals, thresholds)
    assert (codes & 7).tolist() == levels_expected
    assert (codes >> 3).tolist() == [0, 1, 0, 0, 1, 0, 0, 0, 0, 1, 0]
    assert values.decompress(codes, levels).tolist() == [0, 0, 90, 90, -64, 64, 1, 1, 33, -33, 7]
    assert values.decompress([0x0, 0x8], levels).tolist() == [127, -127]


def test_compress_keeps_array_shape():
    totals = np.array([[16, -16], [0, 127]])
    assert values.compress(totals, THRESHOLDS).tolist() == [[0x4, 0xC], [0x0, 0x7]]


def test_copies_worked_by_hand():
    # STORE 20, COMBINE -32, FINAL 5 at SHIFT 1
    total = values.clamp_input(20)
    code = values.compress(total, THRESHOLDS)
    assert (int(code), int(values.output_value(total, 1))) == (0x4, 10)

    total = values.combine(values.decompress(code, LEVELS), -32)
    code = values.compress(total, THRESHOLDS)
    assert (int(total), int(code), int(values.output_value(total, 1))) == (-7, 0xA, -4)

    total = values.combine(values.decompress(code, LEVELS), 5)
    assert (int(total), int(values.output_value(total, 1))) == (-1, -1)


def test_default_table_is_monotonic_and_fits_registers():
    thresholds = values.DEFAULT_THRESHOLDS
    levels = values.DEFAULT_LEVELS
    assert len(thresholds) == 7 and len(levels) == 8
    assert all(0 < low < high <= 127 for low, high in zip(thresholds, thresholds[1:]))
    assert all(0 <= low < high <= 127 for low, high in zip(levels, levels[1:]))


def test_default_table_reproduces_its_levels():
    codes = np.arange(16)
    restored = values.decompress(codes, values.DEFAULT_LEVELS)
    assert values.compress(restored, values.DEFAULT_THRESHOLDS).tolist() == codes.tolist()


# -----------------------------------------------------------------------------
# Output scaling
# -----------------------------------------------------------------------------
@pytest.mark.parametrize(
    "shift, totals, expected",
    [
        (0, [0, 5, -5, 30, 31, 32, -32, 127, -127], [0, 5, -5, 30, 31, 31, -31, 31, -31]),
        (1, [0, 1, -1, 2, 3, -3, 60, 61, 62, -127], [0, 1, -1, 1, 2, -2, 30, 31, 31, -31]),
        (2, [1, 2, -2, 5, 6, -6, 121, 122, 127, -127], [0, 1, -1, 1, 2, -2, 30, 31, 31, -31]),
        (3, [3, 4, -4, 11, 12, -12, 123, 124, 127, -127], [0, 1, -1, 1, 2, -2, 15, 16, 16, -16]),
    ],
)
def test_output_rounds_half_up_and_saturates(shift, totals, expected):
    assert values.output_value(totals, shift).tolist() == expected


def test_output_lane_has_bits_7_and_6_clear():
    assert values.lane_byte([-31, -1, 0, 1, 31]).tolist() == [0x21, 0x3F, 0x00, 0x01, 0x1F]


# -----------------------------------------------------------------------------
# Memory words
# -----------------------------------------------------------------------------
@pytest.mark.parametrize(
    "codes, word",
    [
        ([0, 0, 0, 0, 0, 0, 0, 0], 0x0_0000_0000),
        ([1, 0, 0, 0, 0, 0, 0, 0], 0x1_0000_0001),
        ([0, 0, 0, 0, 8, 0, 0, 0], 0x2_0008_0000),
        ([3, 0, 0, 0, 7, 0, 0, 0], 0x2_0007_0003),
        ([0, 0, 0, 1, 0, 0, 0, 8], 0x3_8000_1000),
        ([15] * 8, 0x0_FFFF_FFFF),
        (list(range(8)), 0x0_7654_3210),
        ([8, 9, 10, 11, 12, 13, 14, 15], 0x0_FEDC_BA98),
    ],
)
def test_pack_word_places_lanes_and_parity(codes, word):
    assert int(values.pack_word(codes)) == word
    assert values.word_codes(word).tolist() == codes
    assert values.word_halves_ok(word).tolist() == [True, True]


@pytest.mark.parametrize(
    "bit, halves",
    [
        (0, [False, True]),
        (15, [False, True]),
        (32, [False, True]),
        (16, [True, False]),
        (31, [True, False]),
        (33, [True, False]),
    ],
)
def test_single_flip_fails_its_half_only(bit, halves):
    word = int(values.pack_word([5, 0xA, 3, 0xC, 1, 0xF, 6, 9]))
    assert values.word_halves_ok(word ^ (1 << bit)).tolist() == halves


def test_two_flips_in_one_half_pass_undetected():
    word = int(values.pack_word([5, 0xA, 3, 0xC, 1, 0xF, 6, 9]))
    assert values.word_halves_ok(word ^ 0x3).tolist() == [True, True]
    assert values.word_halves_ok(word ^ (1 << 16) ^ (1 << 33)).tolist() == [True, True]
    assert values.word_halves_ok(word ^ 0x1 ^ (1 << 16)).tolist() == [False, False]


def test_pack_word_over_beats():
    codes = np.array([[1, 0, 0, 0, 0, 0, 0, 0], [0, 0, 0, 0, 8, 0, 0, 0]])
    words = values.pack_word(codes)
    assert words.tolist() == [0x1_0000_0001, 0x2_0008_0000]
    assert np.array_equal(values.word_codes(words), codes)
    assert values.word_halves_ok(words).shape == (2, 2)
