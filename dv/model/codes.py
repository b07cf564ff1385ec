# =============================================================================
# codes.py : generator matrices of the regression codes
# =============================================================================

import functools
from dataclasses import dataclass

import galois
import numpy as np

GF2 = galois.GF(2)

# Thesis Hamming (7,4) example, rows as printed (Gortan, "Otimização de
# algoritmos de decodificação de códigos de bloco por conjuntos de informação
# visando sua implementação em hardware", UTFPR 2011, section 2.2.2, figure 8).
# Thesis column c is bit c-1 here. The matrix is already systematic.
HAMMING74_ROWS = [
    [1, 0, 0, 0, 1, 1, 0],
    [0, 1, 0, 0, 0, 1, 1],
    [0, 0, 1, 0, 1, 1, 1],
    [0, 0, 0, 1, 1, 0, 1],
]

# Cyclic Golay (23,12) generator, x^11 + x^10 + x^6 + x^5 + x^4 + x^2 + 1
GOLAY23_POLY = [11, 10, 6, 5, 4, 2, 0]


@dataclass(frozen=True)
class Code:
    name: str
    n: int
    k: int
    d: int
    matrix: np.ndarray

    @property
    def rows(self):
        return [bits_to_int(row) for row in self.matrix]

    def encode(self, message):
        word = 0
        for i, row in enumerate(self.rows):
            if (message >> i) & 1:
                word ^= row
        return word

    def encode_array(self, messages):
        return (np.asarray(messages, dtype=np.int64) @ self.matrix) & 1


def bits_to_int(bits):
    value = 0
    for j, bit in enumerate(bits):
        if bit:
            value |= 1 << j
    return value


def int_to_bits(value, width):
    return np.array([(value >> j) & 1 for j in range(width)], dtype=np.uint8)


def systematic(matrix):
    k = matrix.shape[0]
    reduced = GF2(np.asarray(matrix, dtype=np.uint8)).row_reduce()
    reduced = np.asarray(reduced, dtype=np.uint8)
    if not np.array_equal(reduced[:, :k], np.eye(k, dtype=np.uint8)):
        raise ValueError("columns 0 to k-1 are not an information set")
    return reduced


def cyclic_matrix(poly_degrees, n):
    generator = np.zeros(n, dtype=np.uint8)
    for degree in poly_degrees:
        generator[degree] = 1
    k = n - max(poly_degrees)
    return np.array([np.roll(generator, shift) for shift in range(k)], dtype=np.uint8)


def extend(matrix):
    overall = matrix.sum(axis=1, keepdims=True) & 1
    return np.hstack([matrix, overall]).astype(np.uint8)


def poly_degrees(poly):
    return [int(degree) for degree in poly.nonzero_degrees]


# -----------------------------------------------------------------------------
# Codes
# -----------------------------------------------------------------------------
@functools.cache
def hamming74():
    return Code("hamming74", 7, 4, 3, np.array(HAMMING74_ROWS, dtype=np.uint8))


@functools.cache
def bch15():
    bch = galois.BCH(15, 7)
    matrix = cyclic_matrix(poly_degrees(bch.generator_poly), 15)
    return Code("bch15", 15, 7, 5, systematic(matrix))


@functools.cache
def golay24():
    matrix = extend(cyclic_matrix(GOLAY23_POLY, 23))
    return Code("golay24", 24, 12, 8, systematic(matrix))


@functools.cache
def qr48():
    # Either degree-23 factor of x^47 + 1 generates a (47,24,11) quadratic
    # residue code; extension by overall parity gives (48,24,12).
    factors, _ = galois.Poly.Degrees([47, 0]).factors()
    generator = sorted((f for f in factors if f.degree == 23), key=str)[0]
    matrix = extend(cyclic_matrix(poly_degrees(generator), 47))
    return Code("qr48", 48, 24, 12, systematic(matrix))


@functools.cache
def ebch128():
    bch = galois.BCH(127, 64)
    matrix = extend(cyclic_matrix(poly_degrees(bch.generator_poly), 127))
    return Code("ebch128", 128, 64, 22, systematic(matrix))


CODES = {
    "hamming74": hamming74,
    "bch15": bch15,
    "golay24": golay24,
    "qr48": qr48,
    "ebch128": ebch128,
}


def get(name):
    return CODES[name]()


# -----------------------------------------------------------------------------
# Weight checks
# -----------------------------------------------------------------------------
def codebook(code):
    messages = np.arange(1 << code.k, dtype=np.int64)
    bits = (messages[:, None] >> np.arange(code.k)) & 1
    return code.encode_array(bits).astype(np.uint8)


def minimum_distance(code):
    # Split the message into halves so that 2^k words never sit in one array
    # of bits: each word is the XOR of a low-half and a high-half word.
    low_k = code.k // 2
    rows = code.rows
    low = np.zeros(1 << low_k, dtype=object)
    high = np.zeros(1 << (code.k - low_k), dtype=object)
    for index in range(1, len(low)):
        bit = (index & -index).bit_length() - 1
        low[index] = low[index & (index - 1)] ^ rows[bit]
    for index in range(1, len(high)):
        bit = (index & -index).bit_length() - 1
        high[index] = high[index & (index - 1)] ^ rows[low_k + bit]

    lanes = (code.n + 63) // 64
    low_lanes = np.array(
        [[(int(w) >> (64 * q)) & ((1 << 64) - 1) for q in range(lanes)] for w in low],
        dtype=np.uint64,
    )
    high_lanes = np.array(
        [[(int(w) >> (64 * q)) & ((1 << 64) - 1) for q in range(lanes)] for w in high],
        dtype=np.uint64,
    )

    best = code.n
    for index, word in enumerate(high_lanes):
        weights = np.zeros(len(low_lanes), dtype=np.int64)
        for q in range(lanes):
            weights += np.bitwise_count(low_lanes[:, q] ^ word[q]).astype(np.int64)
        if index == 0:
            weights[0] = code.n
        best = min(best, int(weights.min()))
    return best
