# =============================================================================
# test_grand_codes.py : ORBGRAND code set and column SECDED
# =============================================================================

import itertools

import galois
import numpy as np
import pytest

from model.grand import block, code_set

GF2 = galois.GF(2)
ALL_CODES = [*code_set.CODE_SET.values(), code_set.parity16, code_set.pair17]


@pytest.mark.parametrize("make", ALL_CODES, ids=lambda make: make.__name__)
def test_check_matrix_rank_and_generator(make):
    code = make()
    assert code.check.shape == (code.r, code.n)
    assert np.linalg.matrix_rank(GF2(code.check)) == code.r
    assert np.linalg.matrix_rank(GF2(code.generator)) == code.k
    assert not np.any((code.generator.astype(np.int64) @ code.check.T.astype(np.int64)) & 1)


def test_code_set_sizes():
    sizes = {name: (make().n, make().k) for name, make in code_set.CODE_SET.items()}
    assert sizes == {
        "hamming16": (16, 11),
        "golay24": (24, 12),
        "bch127": (127, 113),
        "ebch256": (256, 239),
        "random256": (256, 224),
    }


def test_columns_hold_check_matrix_bits():
    code = code_set.golay24()
    for p, column in enumerate(code.columns):
        assert column < 1 << code.r
        assert [(column >> i) & 1 for i in range(code.r)] == code.check[:, p].tolist()


def test_codewords_have_zero_syndrome():
    rng = np.random.default_rng(5)
    for make in ALL_CODES:
        code = make()
        for word in code.random_codewords(4, rng):
            assert code.syndrome(word) == 0


def test_golay_and_hamming_distance():
    golay = code_set.golay24()
    messages = (np.arange(1 << golay.k)[:, None] >> np.arange(golay.k)) & 1
    weights = golay.encode(messages).sum(axis=1)
    assert sorted(set(weights.tolist())) == [0, 8, 12, 16, 24]
    hamming = code_set.hamming16()
    messages = (np.arange(1 << hamming.k)[:, None] >> np.arange(hamming.k)) & 1
    assert np.sort(hamming.encode(messages).sum(axis=1))[1] == 4


def test_random_code_is_fixed():
    assert code_set.random256().columns[:4] == code_set.random256().columns[:4]
    assert code_set.random_code(40, 32, 1).columns == code_set.random_code(40, 32, 1).columns


# -----------------------------------------------------------------------------
# Column SECDED
# -----------------------------------------------------------------------------
def test_column_layout():
    assert block.COLUMN.width == 39
    assert block.COLUMN.positions[-1] == 38
    assert block.ROW_BITS == 312
    assert block.flip_position(1, 255, 38) == (63, 7 * 39 + 38)
    assert block.flip_position(0, 9, 0) == (1, 39)


def test_every_single_flip_corrected():
    rng = np.random.default_rng(1)
    for _ in range(8):
        data = int(rng.integers(0, 1 << 32))
        word = block.COLUMN.encode(data)
        assert block.COLUMN.decode(word).logged_syndrome == 0
        for bit in range(39):
            read = block.COLUMN.decode(word ^ (1 << bit))
            assert read.corrected and not read.uncorrectable
            assert read.data == data
            assert read.parity == 1


def test_every_double_flip_flagged():
    data = 0x89ABCDEF
    word = block.COLUMN.encode(data)
    for first, second in itertools.combinations(range(39), 2):
        read = block.COLUMN.decode(word ^ (1 << first) ^ (1 << second))
        assert read.uncorrectable and not read.corrected
        assert read.parity == 0 and read.syndrome != 0


def test_syndrome_names_the_bit():
    word = block.COLUMN.encode(0x12345678)
    assert block.COLUMN.decode(word ^ 1).logged_syndrome == 0x43
    assert block.COLUMN.decode(word ^ (1 << 32)).logged_syndrome == 0x41
    assert block.COLUMN.decode(word ^ (1 << 38)).logged_syndrome == 0x40
    assert block.COLUMN.decode(word ^ (1 << 31)).syndrome == 38
