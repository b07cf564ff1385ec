# =============================================================================
# test_secded.py : SECDED code of the memories
# =============================================================================

import itertools

import numpy as np
import pytest

from model import secded


def test_positions_skip_powers_of_two():
    assert secded.hamming_positions(6) == [3, 5, 6, 7, 9, 10]
    assert secded.hamming_positions(128)[-1] == 136
    assert secded.hamming_positions(24)[-1] == 29


@pytest.mark.parametrize("code", [secded.GENERATOR, secded.PATTERN], ids=["generator", "pattern"])
def test_every_single_flip_corrected(code):
    rng = np.random.default_rng(1)
    for _ in range(4):
        data = int.from_bytes(rng.bytes(16), "little") & ((1 << code.data_bits) - 1)
        word = code.encode(data)
        assert code.decode(word).logged_syndrome == 0
        for bit in range(code.width):
            read = code.decode(word ^ (1 << bit))
            assert read.corrected and not read.uncorrectable
            assert read.data == data
            assert read.parity == 1


@pytest.mark.parametrize("code", [secded.GENERATOR, secded.PATTERN], ids=["generator", "pattern"])
def test_every_double_flip_flagged(code):
    rng = np.random.default_rng(2)
    data = int.from_bytes(rng.bytes(16), "little") & ((1 << code.data_bits) - 1)
    word = code.encode(data)
    for first, second in itertools.combinations(range(code.width), 2):
        read = code.decode(word ^ (1 << first) ^ (1 << second))
        assert read.uncorrectable and not read.corrected
        assert read.parity == 0 and read.syndrome != 0


def test_syndrome_names_the_flipped_bit():
    code = secded.PATTERN
    word = code.encode(0x123456)
    assert code.decode(word ^ (1 << 0)).syndrome == 3
    assert code.decode(word ^ (1 << 26)).syndrome == 4
    assert code.decode(word ^ (1 << 29)).logged_syndrome == 0x20
