# =============================================================================
# channel.py : BPSK over AWGN and the 6-bit soft-value quantizer
# =============================================================================

import math

import numpy as np

SOFT_MIN = -32
SOFT_MAX = 31
LEVELS_PER_SIGN = 32


def noise_sigma(n, k, ebno_db):
    rate = k / n
    return math.sqrt(1.0 / (2.0 * rate * 10.0 ** (ebno_db / 10.0)))


def expected_block_maximum(n, sigma):
    # Mean of the largest of n samples of N(1, sigma^2), by integrating 1 - F^n
    # above zero and F^n below it.
    grid = np.linspace(1.0 - 12.0 * sigma, 1.0 + 12.0 * sigma, 24001)
    cdf = np.array([0.5 * (1.0 + math.erf((x - 1.0) / (sigma * math.sqrt(2.0)))) for x in grid])
    cdf_max = cdf**n
    step = grid[1] - grid[0]
    upper = grid >= 0.0
    return float(np.sum(1.0 - cdf_max[upper]) * step - np.sum(cdf_max[~upper]) * step)


def quantizer_step(n, sigma):
    # The receiver in the thesis normalizes each block by its largest level and
    # quantizes the range +-1 into 2^b intervals. A fixed quantizer mimics it by
    # placing full scale at the mean block maximum, so about half of the blocks
    # clip one symbol or more (Gortan, "Otimização de algoritmos de
    # decodificação de códigos de bloco por conjuntos de informação visando sua
    # implementação em hardware", UTFPR 2011, sections 3.4.1 and 3.4.2).
    return expected_block_maximum(n, sigma) / LEVELS_PER_SIGN


def modulate(codewords):
    return 1.0 - 2.0 * np.asarray(codewords, dtype=np.float64)


def quantize(levels, step):
    return np.clip(np.rint(levels / step), SOFT_MIN, SOFT_MAX).astype(np.int64)


class Channel:
    def __init__(self, n, k, ebno_db, seed):
        self.n = n
        self.k = k
        self.ebno_db = ebno_db
        self.sigma = noise_sigma(n, k, ebno_db)
        self.step = quantizer_step(n, self.sigma)
        self.rng = np.random.default_rng(seed)

    def transmit(self, codewords):
        levels = modulate(codewords)
        received = levels + self.rng.normal(0.0, self.sigma, size=levels.shape)
        return quantize(received, self.step)
