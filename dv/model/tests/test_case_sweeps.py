# =============================================================================
# test_case_sweeps.py : reset sweeps and abort pairs of the case generators
# =============================================================================

from pathlib import Path

import pytest

from model import decoder as dec
from model import gen_faults
from model.gen_cases import setup
from model.grand import block as grand_blk
from model.grand import cases as grand_cases
from model.grand import code_set

CASE_DIR = Path(__file__).resolve().parents[2] / "tests" / "cases"


# -----------------------------------------------------------------------------
# Sweeps in the committed cases
# -----------------------------------------------------------------------------
def sweep_steps(path):
    """Steps of every sweep in a stim.txt, each as its commands without
    comments, beats and the RSTW edge."""
    sweeps = []
    steps = None
    for raw in path.read_text().splitlines():
        line = raw.split("#", 1)[0].split()
        if not line:
            continue
        if line[0] == "STEP":
            if steps is None:
                steps = []
            steps.append([])
        elif line[0] == "END":
            sweeps.append(steps)
            steps = None
        elif steps is not None and line[0] != "B":
            steps[-1].append(" ".join(["RSTW", "*", line[2]] if line[0] == "RSTW" else line))
    assert steps is None, f"{path} ends inside a sweep"
    return sweeps


SWEEP_CASES = sorted(
    path.parent.relative_to(CASE_DIR).as_posix()
    for path in CASE_DIR.glob("**/stim.txt")
    if "STEP" in path.read_text().split()
)


def test_sweeps_found():
    assert {"reset_write_load", "reset_write_pattern", "grand/directed_reset_write_load"} <= set(SWEEP_CASES)


# The testbench skips the steps after the one whose reset fell after the
# write's end, so every step must leave the block as the model does.
@pytest.mark.parametrize("name", SWEEP_CASES)
def test_sweep_steps_alike(name):
    for steps in sweep_steps(CASE_DIR / name / "stim.txt"):
        assert len(steps) >= 2
        for index, step in enumerate(steps[1:], start=1):
            assert step == steps[0], f"{name}: step {index} differs from step 0"
        assert sum(command.startswith("RSTW") for command in steps[0]) == 1
        assert steps[0][-1] == "S"


def test_sweep_edges_in_order():
    for name in SWEEP_CASES:
        edges = [int(line.split()[1], 16) for line in (CASE_DIR / name / "stim.txt").read_text().splitlines()
                 if line.startswith("RSTW")]
        assert edges[0] == 0
        assert all(later in (earlier + 1, 0) for earlier, later in zip(edges, edges[1:]))


# -----------------------------------------------------------------------------
# Abort pairs in the models
# -----------------------------------------------------------------------------
def decoder_pair(held):
    case = gen_faults.Case("pair", "abort pair", seed=1)
    golay = setup(case, 0, "golay24", 0, 128)
    soft = gen_faults.random_frames(golay, 3.0, 1, 5)[0]
    beats = case.frame(soft, 0, 128, dec.STOP_BGWG)
    case.abort_pair(3, 2, beats, held)
    return case, beats


def test_decoder_pair_aborts_and_discards():
    case, beats = decoder_pair(held=False)
    result = case.block.results[-1]
    assert result.is_error and result.cause == dec.CAUSE_ABORTED
    assert case.block.beats_discarded == len(beats) - 1
    assert case.block.errors == 1
    assert case.block.irq_status & gen_faults.blk.IRQ_ABORT_DONE
    assert case.lines[-len(beats) - 2:-len(beats)] == ["AB2 3 2", f"F {len(beats):x}"]


def test_decoder_held_pair_decodes_or_aborts():
    case, _ = decoder_pair(held=True)
    assert not case.block.results[-1].is_error
    assert case.block.beats_discarded == 0
    assert len(case.block.results) - 1 in case.either


def test_grand_pair_aborts_and_discards():
    case = grand_cases.Case("pair", "abort pair", seed=1)
    golay = code_set.golay24()
    case.load_slot(0, golay)
    soft = grand_cases.sweep(golay, (4,), 1, 5)[0]
    beats = case.frame_beats(soft, 0, 64)
    case.abort_pair(5, 1, beats)
    result = case.block.results[-1]
    assert result.is_error and result.cause == grand_blk.CAUSE_ABORTED
    assert case.block.beats_discarded == len(beats) - 1
    assert case.block.irq_status & grand_blk.IRQ_ABORT_DONE
    assert "AB2 5 1" in case.lines
