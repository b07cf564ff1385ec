# =============================================================================
# code_set.py : parity-check matrices of the ORBGRAND codes
# =============================================================================

import functools
from dataclasses import dataclass

import galois
import numpy as np

from .. import codes as osd_codes

GF2 = galois.GF(2)
RANDOM_CODE_SEED = 2256


@dataclass(frozen=True)
class Code:
    name: str
    n: int
    k: int
    check: np.ndarray
    generator: np.ndarray

    @property
    def r(self):
        return self.n - self.k

    @property
    def columns(self):
        """Column h_p as an r-bit integer, bit i = H[i][p]."""
        weights = 1 << np.arange(self.r, dtype=np.uint64)
        return [int(value) for value in (self.check.astype(np.uint64) * weights[:, None]).sum(axis=0)]

    def encode(self, messages):
        messages = np.atleast_2d(np.asarray(messages, dtype=np.int64))
        return ((messages @ self.generator) & 1).astype(np.uint8)

    def random_codewords(self, count, rng):
        return self.encode(rng.integers(0, 2, size=(count, self.k)))

    def syndrome(self, word_bits):
        value = 0
        for p, column in enumerate(self.columns):
            if word_bits[p]:
                value ^= column
        return value


def from_generator(name, generator):
    """Code of a systematic generator [I | P], with H = [P^T | I]."""
    generator = np.asarray(generator, dtype=np.uint8)
    k, n = generator.shape
    parity = generator[:, k:]
    check = np.hstack([parity.T, np.eye(n - k, dtype=np.uint8)])
    return Code(name, n, k, check, generator)


def from_check(name, check):
    check = np.asarray(check, dtype=np.uint8)
    r, n = check.shape
    generator = np.asarray(GF2(check).null_space(), dtype=np.uint8)
    return Code(name, n, n - r, check, generator)


def cyclic_generator(n, k):
    bch = galois.BCH(n, k)
    matrix = osd_codes.cyclic_matrix(osd_codes.poly_degrees(bch.generator_poly), n)
    return osd_codes.systematic(matrix)


# -----------------------------------------------------------------------------
# Code set
# -----------------------------------------------------------------------------
@functools.cache
def hamming16():
    check = np.zeros((5, 16), dtype=np.uint8)
    for p in range(15):
        for bit in range(4):
            check[bit, p] = ((p + 1) >> bit) & 1
    check[4, :] = 1
    return from_check("hamming16", check)


@functools.cache
def golay24():
    return from_generator("golay24", osd_codes.golay24().matrix)


@functools.cache
def bch127():
    return from_generator("bch127", cyclic_generator(127, 113))


@functools.cache
def ebch256():
    return from_generator("ebch256", osd_codes.systematic(osd_codes.extend(cyclic_generator(255, 239))))


@functools.cache
def random256():
    rng = np.random.default_rng(RANDOM_CODE_SEED)
    parity = rng.integers(0, 2, size=(224, 32), dtype=np.uint8)
    generator = np.hstack([np.eye(224, dtype=np.uint8), parity])
    return from_generator("random256", generator)


CODE_SET = {
    "hamming16": hamming16,
    "golay24": golay24,
    "bch127": bch127,
    "ebch256": ebch256,
    "random256": random256,
}


# -----------------------------------------------------------------------------
# Directed codes
# -----------------------------------------------------------------------------
@functools.cache
def parity16():
    """Single parity check, r = 1."""
    return from_check("parity16", np.ones((1, 16), dtype=np.uint8))


@functools.cache
def pair17():
    """(17,1) code whose one nonzero word covers positions 0 to 7, so a guess
    and its complement in the word differ by those eight positions only."""
    generator = np.zeros((1, 17), dtype=np.uint8)
    generator[0, :8] = 1
    check = np.asarray(GF2(generator).null_space(), dtype=np.uint8)
    return Code("pair17", 17, 1, check, generator)


@functools.cache
def random_code(n, r, seed):
    rng = np.random.default_rng(seed)
    parity = rng.integers(0, 2, size=(n - r, r), dtype=np.uint8)
    generator = np.hstack([np.eye(n - r, dtype=np.uint8), parity])
    return from_generator(f"random{n}_{r}", generator)


def get(name):
    return CODE_SET[name]()
