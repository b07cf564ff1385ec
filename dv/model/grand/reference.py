# =============================================================================
# reference.py : ORBGRAND reference decoder and guess order
# =============================================================================

import functools
from dataclasses import dataclass

import numpy as np

LIM_MAX = 127
TAIL_RANKS = 8
HEAD_PART_MIN = TAIL_RANKS + 1


# -----------------------------------------------------------------------------
# Guess order
# -----------------------------------------------------------------------------
def distinct_partitions(weight, cap, smallest=1):
    """Partitions of weight into distinct parts in [smallest, cap], largest first."""

    def walk(remainder, largest):
        if remainder == 0:
            yield ()
            return
        for part in range(min(remainder, largest), smallest - 1, -1):
            # parts below this one cannot make up the rest
            if (part - smallest) * (part + smallest - 1) // 2 < remainder - part:
                break
            for rest in walk(remainder - part, part - 1):
                yield (part,) + rest

    yield from walk(weight, cap)


def split(ranks):
    """Head (ranks above 8, largest first) and tail index of a guess."""
    head = tuple(rank for rank in ranks if rank > TAIL_RANKS)
    tail = sum(1 << (rank - 1) for rank in ranks if rank <= TAIL_RANKS)
    return head, tail


def guess_key(ranks):
    head, tail = split(ranks)
    return (sum(ranks), sum(head), head, tail)


@functools.cache
def weight_table(weight, cap):
    """Guesses of one logistic weight in test order, as rank rows padded with 0."""
    cap = min(cap, weight, LIM_MAX)
    guesses = sorted(distinct_partitions(weight, cap), key=guess_key)
    width = max((len(ranks) for ranks in guesses), default=0)
    table = np.zeros((len(guesses), max(width, 1)), dtype=np.int16)
    for row, ranks in enumerate(guesses):
        table[row, : len(ranks)] = ranks
    return table


def guess_order(lim, cap):
    """Every guess up to logistic weight lim, in test order, as rank tuples."""
    order = []
    for weight in range(lim + 1):
        for row in weight_table(weight, cap):
            order.append(tuple(int(rank) for rank in row if rank))
    return order


def head_order(bound, cap):
    """Heads of weight at most bound with parts in [9, cap], in head order."""
    heads = []
    for weight in range(bound + 1):
        heads.extend(sorted(distinct_partitions(weight, cap, HEAD_PART_MIN)))
    return heads


@functools.cache
def head_count(bound, cap):
    """Number of heads of weight at most bound with parts in [9, cap]."""
    if bound < 0:
        return 0
    ways = [1] + [0] * bound
    for part in range(HEAD_PART_MIN, cap + 1):
        for total in range(bound, part - 1, -1):
            ways[total] += ways[total - part]
    return sum(ways)


@functools.cache
def head_sets(total, largest):
    """Sets of distinct parts in [9, largest] that sum to total."""
    if total == 0:
        return 1
    if total < HEAD_PART_MIN or largest < HEAD_PART_MIN:
        return 0
    with_largest = head_sets(total - largest, largest - 1) if largest <= total else 0
    return head_sets(total, largest - 1) + with_largest


def head_position(head, cap):
    """Heads up to and including this one in head order, parts in [9, cap]."""
    parts = sorted(head, reverse=True)
    remainder = sum(parts)
    position = head_count(remainder - 1, cap) + 1

    # heads of the same weight that agree so far and then take a smaller part
    for part in parts:
        for smaller in range(HEAD_PART_MIN, min(part, remainder + 1)):
            position += head_sets(remainder - smaller, smaller - 1)
        remainder -= part
    return position


# -----------------------------------------------------------------------------
# Decoding
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class Guess:
    found: bool
    lw: int = 0
    ranks: tuple = ()

    @property
    def hw(self):
        return len(self.ranks)

    @property
    def head(self):
        return split(self.ranks)[0]

    @property
    def tail(self):
        return split(self.ranks)[1]


@dataclass(frozen=True)
class Decoding:
    guess: Guess
    order: tuple
    s0: int
    hd: int
    codeword: int
    heads: int


def rank_order(mag):
    """Positions by rank: entry j - 1 is the position of rank j."""
    return np.argsort(np.asarray(mag, dtype=np.int64), kind="stable")


def search(bank, s0, lim, n):
    """First guess in test order whose syndrome cancels s0. bank[j] is the
    column of rank j and bank[0] is zero."""
    cap = min(n, LIM_MAX)
    for weight in range(lim + 1):
        table = weight_table(weight, cap)
        if len(table) == 0:
            continue
        syndromes = np.bitwise_xor.reduce(bank[table], axis=1)
        hits = np.flatnonzero(syndromes == s0)
        if hits.size:
            ranks = tuple(int(rank) for rank in table[hits[0]] if rank)
            return Guess(True, weight, ranks)
    return Guess(False)


def job_heads(guess, lim, n):
    """Heads that the search must visit for this result, the H of a case."""
    cap = min(n, lim, LIM_MAX)
    if not guess.found:
        return head_count(lim, cap)
    heads = head_count(min(lim, guess.lw - 1), cap)
    if guess.tail == 0:
        heads = max(heads, head_position(guess.head, cap))
    return heads


def decode(hd_bits, mag, columns, lim):
    """hd_bits and mag per position, columns as r-bit integers per position."""
    n = len(columns)
    order = rank_order(mag)
    columns = np.asarray(columns, dtype=np.uint64)
    hd_bits = np.asarray(hd_bits, dtype=np.uint8)
    s0 = int(np.bitwise_xor.reduce(columns[hd_bits == 1])) if hd_bits.any() else 0

    bank = np.zeros(n + 1, dtype=np.uint64)
    bank[1:] = columns[order]
    guess = search(bank, np.uint64(s0), lim, n)

    hd = sum(1 << p for p in range(n) if hd_bits[p])
    codeword = hd
    for rank in guess.ranks:
        codeword ^= 1 << int(order[rank - 1])
    return Decoding(guess, tuple(int(p) for p in order), s0, hd, codeword, job_heads(guess, lim, n))


# -----------------------------------------------------------------------------
# Exhaustive maximum likelihood
# -----------------------------------------------------------------------------
def ml_decode(soft, codebook, chunk=2048):
    """Index of the codeword of largest correlation with each soft frame."""
    signs = 1.0 - 2.0 * np.asarray(codebook, dtype=np.float64)
    soft = np.asarray(soft, dtype=np.float64)
    best = np.empty(len(soft), dtype=np.int64)
    for start in range(0, len(soft), chunk):
        best[start : start + chunk] = np.argmax(soft[start : start + chunk] @ signs.T, axis=1)
    return best
