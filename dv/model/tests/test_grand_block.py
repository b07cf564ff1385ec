# =============================================================================
# test_grand_block.py : ORBGRAND block model registers, stream and results
# =============================================================================

import numpy as np
import pytest

from model.grand import block as blk
from model.grand import code_set


def loaded_block(code, slot=0):
    model = blk.Block()
    model.write(blk.SLOT_GEOM[slot], blk.geom_word(code.n, code.r))
    for position, column in enumerate(code.columns):
        model.write(blk.MEM_ADDR, position | (slot << 16))
        model.write(blk.MEM_DATA, column)
        assert not model.write(blk.MEM_CMD, blk.CMD_WRITE)
    model.write(blk.SLOT_CTRL[slot], 1)
    return model


def beats(soft, slot, lim, tag):
    word = blk.JobWord(slot, lim, tag)
    count = blk.beats_of(len(soft))
    frame = []
    for beat in range(count):
        tdata = 0
        for lane in range(8):
            position = 8 * beat + lane
            if position < len(soft):
                tdata |= (int(soft[position]) & 0x3F) << (8 * lane)
        frame.append((tdata, int(beat == count - 1), word.tuser() if beat == 0 else 0))
    return frame


def send(model, frame):
    for tdata, tlast, tuser in frame:
        model.beat(tdata, tlast, tuser)


def test_reset_values_and_map():
    model = blk.Block()
    assert model.read(blk.ID) == (0x48444710, False)
    assert model.read(blk.CONFIG) == (0x0001FF00, False)
    assert model.read(0x018) == (0, True)
    assert model.read(0x044) == (0, True)
    assert model.write(0x018, 1)
    assert not model.write(blk.ID, 0)


def test_field_masks_and_geometry_lock():
    model = blk.Block()
    model.write(blk.SLOT_GEOM[0], 0xFFFFFFFF)
    assert model.read(blk.SLOT_GEOM[0])[0] == 0x003F01FF
    model.write(blk.MEM_ADDR, 0xFFFFFFFF)
    assert model.read(blk.MEM_ADDR)[0] == 0x000100FF
    model.write(blk.SLOT_CTRL[0], 1)
    assert model.write(blk.SLOT_GEOM[0], 0)
    assert model.read(blk.SLOT_GEOM[0])[0] == 0x003F01FF


def test_memory_command_rules():
    model = blk.Block()
    assert model.write(blk.MEM_CMD, 0)
    assert model.write(blk.MEM_CMD, 3)
    model.write(blk.MEM_ADDR, 5)
    model.write(blk.MEM_DATA, 0xCAFEF00D)
    assert not model.write(blk.MEM_CMD, blk.CMD_WRITE)
    model.write(blk.MEM_DATA, 0)
    assert not model.write(blk.MEM_CMD, blk.CMD_READ)
    assert model.read(blk.MEM_DATA)[0] == 0xCAFEF00D
    assert model.read(blk.MEM_STATUS)[0] == 0
    model.write(blk.SLOT_CTRL[0], 1)
    assert model.write(blk.MEM_CMD, blk.CMD_WRITE)
    assert not model.write(blk.MEM_CMD, blk.CMD_READ)


def test_column_write_keeps_row_neighbours():
    model = blk.Block()
    for position in range(8):
        model.memory.write(0, position, position)
    model.memory.flip(*blk.flip_position(0, 3, 4))
    model.memory.flip(*blk.flip_position(0, 3, 5))
    model.write(blk.MEM_ADDR, 5)
    model.write(blk.MEM_DATA, 0x55)
    model.write(blk.MEM_CMD, blk.CMD_WRITE)
    assert model.memory.read(0, 3).uncorrectable
    assert model.memory.read(0, 5).data == 0x55


def test_status_word_fields():
    result = blk.Result(tag=0xA5, slot=1, outcome=blk.OUTCOME_SATURATED, n=256, abandoned=1, lw=0x7F, hw=0x1F,
                        saturated=256)
    assert result.status() == (256 << 32) | (0x1F << 24) | (0x7F << 16) | (1 << 14) | (2 << 9) | (1 << 8) | 0xA5
    assert len(result.beats()) == 5
    error = blk.error_result(blk.JobWord(1, 9, 0x3C), blk.CAUSE_CONFIG)
    assert error.beats() == [0x3C | (1 << 8) | (3 << 9) | (3 << 11)]
    assert error.expect_line() == f"R1 0 {error.status():016x}"
    assert blk.Result(tag=0, slot=0, outcome=0, n=127).expect_line(True).startswith("R3A 0 ")


@pytest.mark.parametrize("n, count", [(16, 2), (64, 2), (65, 3), (128, 3), (129, 4), (192, 4), (193, 5), (256, 5)])
def test_saturated_result_beats(n, count):
    for abandoned in (0, 1):
        result = blk.Result(tag=1, slot=0, outcome=blk.OUTCOME_SATURATED, n=n, abandoned=abandoned, codeword=1)
        assert len(result.beats()) == count
        assert result.expect_line().startswith(f"R{count} ")


def test_decoded_frame_and_counters():
    code = code_set.golay24()
    model = loaded_block(code)
    rng = np.random.default_rng(3)
    word = code.random_codewords(1, rng)[0]
    mag = np.arange(1, 25)
    errors = np.zeros(24, dtype=np.uint8)
    errors[[0, 2]] = 1
    send(model, beats(blk.codeword_soft(word, errors, mag), 0, 64, 7))
    result = model.results[-1]
    assert result.outcome == blk.OUTCOME_DECODED
    assert (result.lw, result.hw) == (4, 2)
    assert result.codeword == sum(int(bit) << p for p, bit in enumerate(word))
    assert result.heads == 1
    assert model.read(blk.RESULTS)[0] == 1 and model.read(blk.JOBS_ADMITTED)[0] == 1
    assert model.irq_status == blk.IRQ_RESULT


def test_frame_errors():
    code = code_set.golay24()
    model = loaded_block(code)
    frame = beats(np.full(24, 5), 0, 64, 1)

    # early TLAST
    send(model, [frame[0], (frame[1][0], 1, 0)])
    # no TLAST on the last beat, then two beats discarded through TLAST
    send(model, frame[:2] + [(frame[2][0], 0, 0), (0, 0, 0), (0, 1, 0)])
    # start of frame on beat 1
    send(model, frame[:1] + frame)
    # slot disabled
    send(model, beats(np.full(24, 5), 1, 64, 2))
    causes = [result.cause for result in model.results]
    assert causes == [blk.CAUSE_LENGTH, blk.CAUSE_LENGTH, blk.CAUSE_LENGTH, blk.CAUSE_NONE, blk.CAUSE_CONFIG]
    assert model.beats_discarded == 2 + 2
    assert model.errors == 4


def test_slot_validity():
    for n, r, valid in ((16, 1, True), (16, 15, True), (16, 16, False), (15, 4, False), (256, 32, True),
                        (257, 8, False), (64, 0, False), (64, 33, False)):
        assert blk.Slot(1, blk.geom_word(n & 0x1FF, r)).valid() == valid


def test_ecc_events_and_log():
    code = code_set.golay24()
    model = loaded_block(code)
    model.memory.flip(*blk.flip_position(0, 9, 3))
    model.memory.flip(*blk.flip_position(0, 12, 0))
    model.memory.flip(*blk.flip_position(0, 14, 33))
    send(model, beats(np.full(24, 9), 0, 64, 1))
    assert model.ecc_corrected == 3
    assert (model.ecc_log >> 8) & 0xFF == 14
    assert model.ecc_log >> 31 == 1
    assert model.results[-1].cause == blk.CAUSE_NONE

    model.memory.flip(*blk.flip_position(0, 2, 5))
    model.memory.flip(*blk.flip_position(0, 2, 6))
    send(model, beats(np.full(24, 9), 0, 64, 2))
    assert model.results[-1].cause == blk.CAUSE_CODE_MEM
    assert model.ecc_uncorrectable == 1
    # the corrected columns of row 1 do not displace the uncorrectable one of row 0
    assert model.ecc_log == 0x80400000 | (2 << 8) | model.memory.read(0, 2).logged_syndrome


def ecc_log_after(flips, valid=None):
    """ECC_LOG after one golay24 job with the given (position, bits) flips,
    starting from a log of (position, uncorrectable) when valid is given."""
    model = loaded_block(code_set.golay24())
    if valid is not None:
        position, uncorrectable = valid
        model.ecc_log = blk.ECC_LOG_VALID | (position << 8) | (blk.ECC_LOG_UNCORRECTABLE if uncorrectable else 0)
    for position, bits in flips:
        for bit in bits:
            model.memory.flip(*blk.flip_position(0, position, bit))
    send(model, beats(np.full(24, 9), 0, 64, 1))
    return (model.ecc_log >> 8) & 0xFF, bool(model.ecc_log & blk.ECC_LOG_UNCORRECTABLE), model


@pytest.mark.parametrize(
    "flips, valid, logged",
    [
        # one row: the uncorrectable column wins over a higher corrected one
        ([(3, (1, 2)), (5, (0,))], None, (3, True)),
        ([(3, (1, 2)), (6, (1, 7))], None, (6, True)),
        ([(2, (4,)), (6, (9,))], None, (6, False)),
        # later rows: corrected columns never displace an uncorrectable one
        ([(3, (1, 2)), (20, (0,))], None, (3, True)),
        ([(3, (1, 2)), (12, (5,)), (23, (38,))], None, (3, True)),
        # an uncorrectable column always overwrites
        ([(3, (0,)), (17, (1, 2))], None, (17, True)),
        ([(3, (1, 2)), (17, (3, 4))], None, (17, True)),
        ([(1, (0,))], (9, True), (9, True)),
        ([(1, (0, 1))], (9, True), (1, True)),
        ([(1, (0,))], (9, False), (1, False)),
    ],
)
def test_ecc_log_rule(flips, valid, logged):
    position, uncorrectable, model = ecc_log_after(flips, valid)
    assert (position, uncorrectable) == logged
    assert model.ecc_corrected + model.ecc_uncorrectable == len(flips)


def test_ecc_log_cleared_valid_lets_a_corrected_event_in():
    _, _, model = ecc_log_after([(3, (1, 2)), (20, (0,))])
    model.write(blk.ECC_LOG, blk.ECC_LOG_VALID)
    assert model.ecc_log & blk.ECC_LOG_VALID == 0
    model.memory.flip(*blk.flip_position(0, 3, 1))
    model.memory.flip(*blk.flip_position(0, 3, 2))
    send(model, beats(np.full(24, 9), 0, 64, 2))
    assert model.results[-1].cause == blk.CAUSE_NONE
    assert (model.ecc_log >> 8) & 0xFF == 20 and model.ecc_log >> 22 & 1 == 0 and model.ecc_log >> 31


def test_saturated_outcome():
    code = code_set.golay24()
    model = loaded_block(code)
    send(model, beats(np.full(24, 31), 0, 64, 1))
    assert model.results[-1].outcome == blk.OUTCOME_DECODED
    assert model.results[-1].saturated == 24
    model.write(blk.CONFIG, 23 << 8)
    send(model, beats(np.full(24, -32), 0, 64, 2))
    assert model.results[-1].outcome == blk.OUTCOME_SATURATED
    assert model.results[-1].abandoned == 0


def test_abort_rewrites_waiting_results():
    code = code_set.golay24()
    model = loaded_block(code)
    for tag in range(3):
        send(model, beats(np.full(24, 9), 0, 64, tag))
    frame = beats(np.full(24, 9), 0, 64, 3)
    send(model, frame[:1])
    model.abort(1, 2)
    assert [result.cause for result in model.results] == [0, blk.CAUSE_ABORTED, 0, blk.CAUSE_ABORTED]
    assert model.errors == 2 and model.results_count == 4
    send(model, frame[1:])
    assert model.beats_discarded == 2
