# =============================================================================
# test_channel.py : noise level and quantizer
# =============================================================================

import numpy as np
import pytest

from model import channel


def test_sigma_golay_1db():
    assert channel.noise_sigma(24, 12, 1.0) == pytest.approx(0.8913, abs=5e-5)


@pytest.mark.parametrize(
    "n, k, ebno, expected",
    [(15, 7, 1, 2.6014), (24, 12, 3, 2.3788), (48, 24, 5, 2.2558)],
)
def test_block_maximum_matches_thesis_tables(n, k, ebno, expected):
    sigma = channel.noise_sigma(n, k, ebno)
    assert channel.expected_block_maximum(n, sigma) == pytest.approx(expected, abs=1e-3)


def test_quantizer_range_and_sign():
    levels = np.array([-100.0, -0.04, 0.0, 0.04, 100.0])
    assert channel.quantize(levels, 0.1).tolist() == [-32, 0, 0, 0, 31]


def test_some_frames_saturate_at_1db():
    link = channel.Channel(24, 12, 1.0, seed=3)
    soft = link.transmit(np.zeros((400, 24), dtype=np.uint8))
    saturated = (np.abs(soft) >= 31).any(axis=1).mean()
    assert 0.05 < saturated < 0.95


def test_fixed_seed_repeats():
    first = channel.Channel(24, 12, 2.0, seed=9).transmit(np.zeros((3, 24)))
    second = channel.Channel(24, 12, 2.0, seed=9).transmit(np.zeros((3, 24)))
    assert np.array_equal(first, second)
