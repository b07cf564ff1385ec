# =============================================================================
# test_grand_reference.py : ORBGRAND guess order and reference decoder
# =============================================================================

import functools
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


# -----------------------------------------------------------------------------
# Head and guess counts to LIM_MAX
# -----------------------------------------------------------------------------
LIM_MAX = reference.LIM_MAX
LENGTHS = (17, 24, 256)

# Heads and guesses of weight at most L for n >= L, from the specification
SPEC_HEADS = {16: 9, 32: 85, 48: 582, 64: 3126, 80: 14250, 96: 57467, 127: 661464}
SPEC_GUESSES = {16: 169, 32: 2765, 48: 24661, 64: 158745, 80: 826605, 96: 3696096, 127: 49362731}

# The model lists every guess that it counts, so its guess tables are read up
# to these limits only. Past them the tables take minutes (49,362,731 guesses
# at n = 256 and LIM = 127), and the counts are checked between the counting
# methods of this file and against the specification's table instead.
MODEL_GUESS_LIMIT = {17: LIM_MAX, 24: 80, 256: 80}


def distinct_sums(low, high, weight_max=LIM_MAX):
    """Sets of distinct integers in [low, high], counted by their sum.

    A set of d parts is the d least values plus a partition of the excess into
    at most d parts of at most size - d, which the Gaussian binomial [size, d]
    counts. The binomials follow [s, d] = [s - 1, d - 1] + q^d [s - 1, d]."""
    size = max(high - low + 1, 0)
    depth = 0
    while (depth + 1) * low + depth * (depth + 1) // 2 <= weight_max:
        depth += 1

    binomial = np.zeros((depth + 1, weight_max + 1), dtype=np.int64)
    binomial[0, 0] = 1
    for s in range(1, size + 1):
        for d in range(min(s, depth), 0, -1):
            raised = np.zeros(weight_max + 1, dtype=np.int64)
            raised[d:] = binomial[d, : weight_max + 1 - d]
            binomial[d] = binomial[d - 1] + raised

    counts = np.zeros(weight_max + 1, dtype=np.int64)
    for d in range(depth + 1):
        least = d * low + d * (d - 1) // 2
        counts[least:] += binomial[d, : weight_max + 1 - least]
    return counts


def guess_sums_by_split(n, weight_max=LIM_MAX):
    """Guesses counted by LW as a head of parts from 9 up joined to one of 256 tails."""
    tails = np.zeros(weight_max + 1, dtype=np.int64)
    for tail in range(1 << 8):
        ranks = [rank for rank in range(1, 9) if tail >> (rank - 1) & 1]
        if max(ranks, default=0) <= n and sum(ranks) <= weight_max:
            tails[sum(ranks)] += 1
    return np.convolve(distinct_sums(9, n, weight_max), tails)[: weight_max + 1]


@functools.cache
def model_heads(n):
    return reference.head_order(LIM_MAX, min(n, LIM_MAX))


def test_counting_methods_agree_with_brute_force():
    n = 17
    heads = np.zeros(LIM_MAX + 1, dtype=np.int64)
    guesses = np.zeros(LIM_MAX + 1, dtype=np.int64)
    for size in range(n + 1):
        for ranks in itertools.combinations(range(1, n + 1), size):
            if sum(ranks) <= LIM_MAX:
                guesses[sum(ranks)] += 1
                heads[sum(ranks)] += min(ranks, default=9) >= 9
    assert heads.tolist() == distinct_sums(9, n).tolist()
    assert guesses.tolist() == distinct_sums(1, n).tolist()


@pytest.mark.parametrize("n", LENGTHS)
def test_counting_methods_agree(n):
    assert distinct_sums(1, n).tolist() == guess_sums_by_split(n).tolist()


def test_counts_match_specification_table():
    heads = np.cumsum(distinct_sums(9, 256))
    guesses = np.cumsum(distinct_sums(1, 256))
    for limit, count in SPEC_HEADS.items():
        assert heads[limit] == count, limit
        assert reference.head_count(limit, LIM_MAX) == count, limit
    for limit, count in SPEC_GUESSES.items():
        assert guesses[limit] == count, limit
    assert len(model_heads(256)) == SPEC_HEADS[LIM_MAX]


@pytest.mark.parametrize("n", LENGTHS)
def test_head_counts_to_lim_max(n):
    heads = np.cumsum(distinct_sums(9, n))
    for limit in range(LIM_MAX + 1):
        # H counts heads with parts no larger than min(n, LIM)
        assert distinct_sums(9, min(n, limit), limit).sum() == heads[limit], limit
        assert reference.head_count(limit, min(n, LIM_MAX)) == heads[limit], limit
        assert reference.job_heads(reference.Guess(False), limit, n) == heads[limit], limit

    # a decoded job whose tail is not empty visits the heads of weight below LW
    for weight in range(1, LIM_MAX + 1):
        ranks = (weight,) if weight <= 8 else (weight - 1, 1)
        if max(ranks) <= n:
            guess = reference.Guess(True, weight, ranks)
            assert reference.job_heads(guess, LIM_MAX, n) == heads[weight - 1], weight


# Every head of weight at most this limit is placed by head_position. Past it
# at n = 256 the check takes about ten seconds more.
HEAD_POSITION_LIMIT = {17: LIM_MAX, 24: LIM_MAX, 256: 96}


@pytest.mark.parametrize("n", LENGTHS)
def test_empty_tail_heads_to_lim_max(n):
    heads = np.cumsum(distinct_sums(9, n))
    for index, head in enumerate(model_heads(n)):
        weight = sum(head)
        if weight > HEAD_POSITION_LIMIT[n]:
            break
        assert reference.head_position(head, min(n, LIM_MAX)) == index + 1, head

        # the result's own head and every head before it, which include all
        # heads of weight below LW
        guess = reference.Guess(True, weight, head)
        assert reference.job_heads(guess, LIM_MAX, n) == index + 1, head
        assert index + 1 > (heads[weight - 1] if weight else 0), head

        # the same head with a tail visits only the heads below its LW
        for tail in ((1,), (8, 2)):
            if weight + sum(tail) <= LIM_MAX:
                guess = reference.Guess(True, weight + sum(tail), head + tail)
                assert reference.job_heads(guess, LIM_MAX, n) == heads[weight + sum(tail) - 1], head


@pytest.mark.parametrize("n", LENGTHS)
def test_head_order_to_lim_max(n):
    heads = model_heads(n)
    keys = [(sum(head), head) for head in heads]
    assert all(first < second for first, second in zip(keys, keys[1:]))
    assert all(all(high > low for high, low in zip(head, head[1:])) for head in heads)
    assert all(head[-1] >= 9 and head[0] <= n for head in heads[1:])
    weights = np.bincount([weight for weight, _ in keys], minlength=LIM_MAX + 1)
    assert weights.tolist() == distinct_sums(9, n).tolist()


@pytest.mark.parametrize("n", LENGTHS)
def test_guess_tables_to_limit(n):
    counts = distinct_sums(1, n)
    for weight in range(MODEL_GUESS_LIMIT[n] + 1):
        table = reference.weight_table(weight, n).astype(np.int64)
        assert len(table) == counts[weight], weight
        assert (table.sum(axis=1) == weight).all(), weight
        assert table.max() <= n, weight
        left, right = table[:, :-1], table[:, 1:]
        assert ((left > right) | ((left == 0) & (right == 0))).all(), weight
        assert len(np.unique(table, axis=0)) == len(table), weight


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


@pytest.mark.parametrize("rank, below, before", [(64, 2829, 296), (60, 1886, 203), (40, 206, 25)])
def test_single_flip_heads(rank, below, before):
    # a one-part head is the last of its weight, so H takes every head of
    # weight up to the rank
    guess = reference.Guess(True, rank, (rank,))
    same_weight = sorted(reference.distinct_partitions(rank, 64, reference.HEAD_PART_MIN))
    assert same_weight.index((rank,)) == before == len(same_weight) - 1
    assert reference.head_count(rank - 1, 64) == below
    assert reference.job_heads(guess, 64, 256) == below + before + 1 == reference.head_count(rank, 64)


def test_job_heads_rank_64():
    # n = 256, LIM = 64: 2,829 heads of weight 63 or less, and (64) is the
    # last of the 297 heads of weight 64
    assert reference.head_count(63, 64) == 2829
    assert reference.head_position((64,), 64) == 3126
    assert reference.job_heads(reference.Guess(True, 64, (64,)), 64, 256) == 3126
    assert reference.job_heads(reference.Guess(True, 64, (63, 1)), 64, 256) == 2829
    assert reference.job_heads(reference.Guess(False), 64, 256) == 3126

    # two flips at ranks 34 and 30 leave 58 heads of weight 64 after (34 30)
    assert reference.head_position((34, 30), 64) == 3126 - 58
    assert reference.job_heads(reference.Guess(True, 64, (34, 30)), 64, 256) == 3068


def test_job_heads_by_hand_n16():
    # heads at n = 16, parts 9 to 16, by weight:
    #   0      ()                                   1 in all
    #   9-16   (9) to (16)                          9
    #   17-18  none
    #   19     (10 9)                               10
    #   20     (11 9)                               11
    #   21     (11 10) (12 9)                       13
    #   22     (12 10) (13 9)                       15
    #   23     (12 11) (13 10) (14 9)               18
    #   24     (13 11) (14 10) (15 9)               21
    def heads(lw, ranks, lim=30):
        return reference.job_heads(reference.Guess(True, lw, ranks), lim, 16)

    assert heads(0, ()) == 1
    assert heads(1, (1,)) == 1
    assert heads(9, (9,)) == 2
    assert heads(16, (16,)) == 9
    assert heads(22, (12, 10)) == 14
    assert heads(22, (13, 9)) == 15
    assert heads(23, (13, 9, 1)) == 15
    assert heads(24, (14, 10), lim=24) == 20
    assert heads(24, (15, 9), lim=24) == 21
    assert heads(24, (14, 9, 1), lim=24) == 18
    assert reference.job_heads(reference.Guess(False), 22, 16) == 15
    assert reference.job_heads(reference.Guess(False), 18, 16) == 9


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
    assert reference.job_heads(reference.Guess(True, 18, (18,)), 64, 256) == 11
    assert reference.job_heads(reference.Guess(True, 16, (16,)), 64, 256) == 9
    assert reference.job_heads(reference.Guess(True, 18, (10, 8)), 64, 256) == 10
    assert reference.job_heads(reference.Guess(False), 64, 256) == 3126
    assert reference.job_heads(reference.Guess(True, 0, ()), 64, 256) == 1
    assert reference.job_heads(reference.Guess(False), 0, 256) == 1


def test_ml_decode_picks_largest_correlation():
    codebook = np.array([[0, 0, 0], [1, 1, 1]])
    soft = np.array([[5, 5, -3], [-5, 1, -3]])
    assert reference.ml_decode(soft, codebook).tolist() == [0, 1]


def test_sigma_golay_1db():
    assert channel.noise_sigma(24, 12, 1.0) == pytest.approx(0.8913, abs=5e-5)
