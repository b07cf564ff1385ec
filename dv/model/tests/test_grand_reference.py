# =============================================================================
# test_grand_reference.py : ORBGRAND guess order and reference decoder
# =============================================================================

import itertools

import numpy as np
import pytest

from model import channel
from model.grand import reference


@pytest.mark.parametrize("limit, heads", [(16, 9), (32, 85), (48, 582), (64, 3126), (80, 14250)])
def test_head_counts(limit, heads):
    assert reference.head_count(limit, 127) == heads
    assert len(reference.head_order(limit, 127)) == heads


@pytest.mark.parametrize("limit, guesses", [(16, 169), (32, 2765), (48, 24661), (64, 158745)])
def test_guess_counts(limit, guesses):
    assert sum(len(reference.weight_table(weight, 256)) for weight in range(limit + 1)) == guesses


def test_head_order_starts_as_specified():
    expected = [(), (9,), (10,), (11,), (12,), (13,), (14,), (15,), (16,), (17,), (18,), (10, 9), (19,),
                (11, 9), (20,), (11, 10), (12, 9), (21,)]
    assert reference.head_order(21, 127) == expected


def test_guess_order_within_one_weight():
    # LW 5: tails (1 4) t = 9, (2 3) t = 6, (5) t = 16
    assert reference.guess_order(5, 256)[-3:] == [(3, 2), (4, 1), (5,)]
    # LW 19: (10 9) before (19), and a head with a tail after the lighter heads
    weight_19 = [ranks for ranks in reference.guess_order(19, 256) if sum(ranks) == 19]
    heads = [reference.split(ranks)[0] for ranks in weight_19]
    assert heads.index((10, 9)) < heads.index((19,))
    assert heads.index((11,)) < heads.index((10, 9))
    assert weight_19[0] == (6, 5, 4, 3, 1)


@pytest.mark.parametrize("rank, heads, before", [(64, 2829, 296), (60, 1886, 203), (40, 206, 25)])
def test_single_flip_heads(rank, heads, before):
    # a one-part head is the last of its weight, so H leaves out the heads before it
    guess = reference.Guess(True, rank, (rank,))
    assert reference.job_heads(guess, 64, 256) == heads
    same_weight = sorted(reference.distinct_partitions(rank, 64, reference.HEAD_PART_MIN))
    assert same_weight.index((rank,)) == before == len(same_weight) - 1
    assert heads + before + 1 == reference.head_count(rank, 64)


def test_parts_capped_by_n():
    assert reference.guess_order(20, 5)[-1] == (5, 4, 3, 2, 1)
    assert len(reference.guess_order(20, 5)) == 2**5
    assert all(max(ranks, default=0) <= 17 for ranks in reference.guess_order(40, 17))
    assert reference.head_count(127, 17) == 512
    assert reference.head_count(100, 16) == 2**8
    assert reference.head_count(99, 16) == 2**8 - 1


def test_nine_part_head_needs_n_17():
    heads = reference.head_order(127, 17)
    assert max(len(head) for head in heads) == 9
    assert max(len(head) for head in reference.head_order(127, 16)) == 8


def brute_force(bank, s0, lim, n):
    """Every subset of ranks, sorted by LW, head weight, head list and tail."""
    guesses = []
    for size in range(n + 1):
        for ranks in itertools.combinations(range(1, n + 1), size):
            if sum(ranks) > lim:
                continue
            head = tuple(sorted((rank for rank in ranks if rank >= 9), reverse=True))
            tail = sum(2 ** (rank - 1) for rank in ranks if rank < 9)
            guesses.append(((sum(ranks), sum(head), head, tail), ranks))
    guesses.sort()
    for _, ranks in guesses:
        value = s0
        for rank in ranks:
            value ^= int(bank[rank])
        if value == 0:
            return sum(ranks), tuple(sorted(ranks))
    return None


@pytest.mark.parametrize("seed", range(12))
def test_search_matches_brute_force(seed):
    rng = np.random.default_rng(seed)
    n = 16
    r = int(rng.integers(3, 9))
    lim = int(rng.integers(0, 60))
    bank = np.zeros(n + 1, dtype=np.uint64)
    bank[1:] = rng.integers(0, 1 << r, size=n)
    s0 = int(rng.integers(0, 1 << r))
    guess = reference.search(bank, np.uint64(s0), lim, n)
    expected = brute_force(bank, s0, lim, n)
    if expected is None:
        assert not guess.found
    else:
        assert guess.found and (guess.lw, tuple(sorted(guess.ranks))) == expected


def test_decode_hand_made():
    # r = 4 parity checks of a (16,12) code: columns are the numbers 1 to 15
    # and 1 again, so positions 0 and 15 share a column
    columns = [p + 1 for p in range(15)] + [1]
    mag = [20] * 16
    mag[6] = 2
    mag[11] = 1
    hd = [0] * 16
    hd[6] = 1
    decoding = reference.decode(hd, mag, columns, 10)
    assert decoding.order[:2] == (11, 6)
    assert decoding.s0 == 7
    assert decoding.guess.found and decoding.guess.ranks == (2,) and decoding.guess.lw == 2
    assert decoding.codeword == 0
    assert decoding.heads == 1

    # a flip at rank 1 only is cheaper than at rank 2
    hd = [0] * 16
    hd[11] = 1
    decoding = reference.decode(hd, mag, columns, 10)
    assert decoding.guess.ranks == (1,) and decoding.codeword == 0

    # tie of positions 0 and 15 at equal magnitude goes to position 0 (rank 3)
    hd = [0] * 16
    hd[15] = 1
    decoding = reference.decode(hd, mag, columns, 10)
    assert decoding.order[2] == 0
    assert decoding.guess.ranks == (3,)
    assert decoding.codeword == (1 << 15) | 1

    # nothing within the limit
    decoding = reference.decode(hd, mag, columns, 2)
    assert not decoding.guess.found and decoding.codeword == 1 << 15
    assert decoding.heads == 1


def test_job_heads():
    found = reference.Guess(True, 18, (18,))
    assert reference.job_heads(found, 64, 256) == 10
    assert reference.job_heads(reference.Guess(True, 16, (16,)), 64, 256) == 8
    assert reference.job_heads(reference.Guess(False), 64, 256) == 3126
    assert reference.job_heads(reference.Guess(True, 0, ()), 64, 256) == 0
    assert reference.job_heads(reference.Guess(False), 0, 256) == 1


def test_ml_decode_picks_largest_correlation():
    codebook = np.array([[0, 0, 0], [1, 1, 1]])
    soft = np.array([[5, 5, -3], [-5, 1, -3]])
    assert reference.ml_decode(soft, codebook).tolist() == [0, 1]


def test_sigma_golay_1db():
    assert channel.noise_sigma(24, 12, 1.0) == pytest.approx(0.8913, abs=5e-5)
