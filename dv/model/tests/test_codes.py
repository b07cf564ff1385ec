# =============================================================================
# test_codes.py : code parameters and the thesis column examples
# =============================================================================

import itertools

import numpy as np
import pytest

from model import codes
from model import decoder as dec

GF2 = codes.GF2


def rank(matrix):
    return int(np.linalg.matrix_rank(GF2(np.asarray(matrix, dtype=np.uint8))))


@pytest.mark.parametrize(
    "name, n, k, d",
    [
        ("hamming74", 7, 4, 3),
        ("bch15", 15, 7, 5),
        ("golay24", 24, 12, 8),
        ("qr48", 48, 24, 12),
    ],
)
def test_parameters_exhaustive(name, n, k, d):
    code = codes.get(name)
    assert code.matrix.shape == (k, n)
    assert np.array_equal(code.matrix[:, :k], np.eye(k, dtype=np.uint8))
    assert rank(code.matrix) == k
    assert codes.minimum_distance(code) == d


def test_ebch128_by_bound():
    # 2^64 words are out of reach, so d rests on the BCH bound: the (127,64)
    # generator has 20 consecutive roots (designed distance 21) and the overall
    # parity bit makes every weight even.
    code = codes.ebch128()
    assert code.matrix.shape == (64, 128)
    assert np.array_equal(code.matrix[:, :64], np.eye(64, dtype=np.uint8))
    assert rank(code.matrix) == 64
    assert codes.galois.BCH(127, 64).d == 21
    assert not (code.matrix.sum(axis=1) & 1).any()

    # every row of the punctured code is a multiple of the generator
    bch = codes.galois.BCH(127, 64)
    for row in code.matrix:
        poly = codes.galois.Poly(row[:127][::-1], field=GF2)
        assert poly % bch.generator_poly == 0


def test_message_is_low_columns():
    code = codes.golay24()
    rng = np.random.default_rng(5)
    for message in rng.integers(0, 1 << 12, size=50):
        word = code.encode(int(message))
        assert word & 0xFFF == message


def test_hamming74_dependent_columns():
    # thesis columns 1, 2, 5, 7: the fourth is the sum of the other three
    code = codes.hamming74()
    columns = [code.matrix[:, c - 1] for c in (1, 2, 5, 7)]
    assert rank(np.array(columns).T) == 3
    assert np.array_equal(columns[3], (columns[0] + columns[1] + columns[2]) & 1)

    reduction = dec.reduce(code.rows, 7, 4, [0, 1, 4, 6])
    assert reduction.pivot_cols == [0, 1, 4]
    assert reduction.deferred == [6]


def test_hamming74_independent_columns():
    code = codes.hamming74()
    columns = [code.matrix[:, c - 1] for c in (4, 5, 6, 7)]
    assert rank(np.array(columns).T) == 4

    reduction = dec.reduce(code.rows, 7, 4, [3, 4, 5, 6])
    assert reduction.pivot_cols == [3, 4, 5, 6]
    assert reduction.deferred == []


def test_bch15_information_sets():
    code = codes.bch15()
    independent = 0
    total = 0
    for subset in itertools.combinations(range(15), 7):
        total += 1
        reduction = dec.reduce(code.rows, 15, 7, list(subset))
        independent += len(reduction.pivot_cols) == 7
    assert total == 6435
    assert independent == 3240
