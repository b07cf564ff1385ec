# =============================================================================
# loss.py : compression loss of the soft-combining buffer
# =============================================================================

import argparse
import sys
from dataclasses import dataclass

import numpy as np

from .. import channel, codes
from . import values

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
FRAMES = 20000
SEED = 8100
LOSS_DB = 0.1
BATCH = 2000


@dataclass(frozen=True)
class Case:
    name: str
    copies: int
    shift: int
    ebno_db: float


# Eb/No is per copy, set once as the 0.05 dB step nearest to 1 % frame errors
# through the block with the default table, over 200,000 frames of seeds other
# than the default.
CASES = (
    Case("two copies",  2, 1,  0.15),
    Case("four copies", 4, 2, -2.80),
)


# -----------------------------------------------------------------------------
# Frames
# -----------------------------------------------------------------------------
def draw_frames(code, count, copies, seed):
    """Sent messages and unit normal noise, one row of noise per copy."""
    rng = np.random.default_rng(seed)
    messages = rng.integers(0, 1 << code.k, size=count)
    noise = rng.standard_normal((count, copies, code.n))
    return messages, noise


def soft_values(code, book, messages, noise, ebno_db):
    sigma = channel.noise_sigma(code.n, code.k, ebno_db)
    step = channel.quantizer_step(code.n, sigma)
    levels = channel.modulate(book[messages])[:, None, :]
    return channel.quantize(levels + sigma * noise, step)


# -----------------------------------------------------------------------------
# Block
# -----------------------------------------------------------------------------
def through_block(soft, shift, table=None):
    """Output of the FINAL copy after STORE and COMBINE of the earlier ones.

    Copies run along axis 1. Without a table the stored sums stay exact.
    """
    total = values.clamp_input(soft[:, 0])
    for copy in range(1, soft.shape[1]):
        stored = total
        if table is not None:
            thresholds, levels = table
            stored = values.decompress(values.compress(total, thresholds), levels)
        total = values.combine(stored, soft[:, copy])
    return values.output_value(total, shift)


# -----------------------------------------------------------------------------
# Exhaustive ML
# -----------------------------------------------------------------------------
def ml_errors(book, messages, soft):
    """Frame errors of correlation ML over every codeword, first maximum wins."""
    # Correlate in float32 to use the BLAS product. Sums of 24 values below 32
    # are exact there, so ties break as they would in integers.
    signs = channel.modulate(book).astype(np.float32).T
    errors = 0
    for first in range(0, len(messages), BATCH):
        part = slice(first, first + BATCH)
        correlation = soft[part].astype(np.float32) @ signs
        errors += int((correlation.argmax(axis=1) != messages[part]).sum())
    return errors


def run_case(case, code, book, frames, seed, table):
    messages, noise = draw_frames(code, frames, case.copies, seed)
    block = through_block(soft_values(code, book, messages, noise, case.ebno_db),
                          case.shift, table)
    exact = through_block(soft_values(code, book, messages, noise, case.ebno_db - LOSS_DB),
                          case.shift)
    return ml_errors(book, messages, block), ml_errors(book, messages, exact)


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Measure the compression loss of the default table.")
    parser.add_argument("--frames", type=int, default=FRAMES)
    parser.add_argument("--seed", type=int, default=SEED)
    args = parser.parse_args()

    code = codes.golay24()
    book = codes.codebook(code)
    table = (values.DEFAULT_THRESHOLDS, values.DEFAULT_LEVELS)
    print(f"compression loss: extended Golay ({code.n},{code.k}), exhaustive ML, "
          f"{args.frames} frames, seed {args.seed}")
    print("thresholds T1..T7  " + " ".join(f"{value:3d}" for value in table[0]))
    print("levels R0..R7      " + " ".join(f"{value:3d}" for value in table[1]))
    print(f"{'case':<12} {'copies':>6} {'SHIFT':>5} {'Eb/No x':>8} {'table at x':>11} "
          f"{'exact at x-' + str(LOSS_DB):>15} {'result':>6}")

    failed = False
    for index, case in enumerate(CASES):
        block_errors, exact_errors = run_case(case, code, book, args.frames,
                                              args.seed + index, table)
        passed = block_errors <= exact_errors
        failed |= not passed
        print(f"{case.name:<12} {case.copies:>6} {case.shift:>5} {case.ebno_db:>8.2f} "
              f"{block_errors:>11} {exact_errors:>15} {'PASS' if passed else 'FAIL':>6}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
