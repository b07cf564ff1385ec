# =============================================================================
# test_comb_block.py : soft-combining buffer model against worked cases
# =============================================================================

from pathlib import Path

import pytest

from model.comb import block as blk
from model.comb import values

# Reset table of the interface specification
RESET_THRESHOLDS = (4, 7, 11, 15, 21, 29, 43)
RESET_LEVELS = (1, 5, 8, 12, 17, 25, 33, 50)
RESET_TABLE_WORDS = {
    blk.QTHRESH0: 0x0F0B0704,
    blk.QTHRESH1: 0x002B1D15,
    blk.QLEVEL0: 0x0C080501,
    blk.QLEVEL1: 0x32211911,
}

# Table of most worked cases, T 4, 7, 11, 15, 21, 29, 43 and R 1, 5, 8, 12,
# 17, 25, 33, 50, loaded by register writes
WORKED_TABLE_WORDS = {
    blk.QTHRESH0: 0x0F0B0704,
    blk.QTHRESH1: 0x002B1D15,
    blk.QLEVEL0: 0x0C080501,
    blk.QLEVEL1: 0x32211911,
}

# Table of the clip cases, with R7 at the top of the field
WIDE_TABLE_WORDS = {
    blk.QTHRESH0: 0x08040201,
    blk.QTHRESH1: 0x00402010,
    blk.QLEVEL0: 0x28140A00,
    blk.QLEVEL1: 0x7F64503C,
}

DOWN = 0x15A5A5


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
def load_table(model, words):
    for addr, word in words.items():
        assert not model.write(addr, word)


def worked_model():
    model = blk.Block()
    load_table(model, WORKED_TABLE_WORDS)
    return model


def lane_bytes(lane_values, high=0):
    """Input bytes of soft values, bits [7:6] set to high."""
    return blk.pack_bytes([(value & 0x3F) | (high << 6) for value in lane_values])


def send(model, proc, op, shift, beats, nb=None, last=None, high=0):
    """Send a frame of the given lane values and return the output tdata.

    nb defaults to the number of beats and last to the final beat.
    """
    job = blk.Job(proc, op, shift, len(beats) if nb is None else nb)
    last = len(beats) - 1 if last is None else last
    out = []
    for index, lane_values in enumerate(beats):
        tuser = blk.make_tuser(job, DOWN, sof=True) if index == 0 else (DOWN << 1)
        beat = model.beat(tuser, lane_bytes(lane_values, high), int(index == last))
        out.append(beat.tdata)
    return out


def read(model, addr):
    data, error = model.read(addr)
    assert not error
    return data


def entry(model, proc):
    return read(model, blk.ENTRY[proc])


def counters(model):
    return {addr: read(model, addr) for addr in blk.COUNTERS}


def sync_read(model, addr):
    model.sync()
    return read(model, addr)


# -----------------------------------------------------------------------------
# Reset values and register access
# -----------------------------------------------------------------------------
def test_reset_table_is_the_specification_table():
    assert tuple(values.DEFAULT_THRESHOLDS) == RESET_THRESHOLDS
    assert tuple(values.DEFAULT_LEVELS) == RESET_LEVELS
    model = blk.Block()
    for addr, word in RESET_TABLE_WORDS.items():
        assert model.read(addr) == (word, False)


def test_reset_values():
    model = blk.Block()
    assert model.read(blk.ID) == (0x48444310, False)
    for addr in (blk.STATUS, blk.RELEASE, blk.IRQ_STATUS, blk.IRQ_ENABLE, blk.PARITY_LOG, *blk.COUNTERS, *blk.ENTRY):
        assert model.read(addr) == (0, False)
    assert model.irq == 0


@pytest.mark.parametrize("addr", [0x00C, 0x028, 0x02C, 0x034, 0x03C, 0x05C, 0x07C, 0x0C0, 0x100, 0xFFC])
def test_unmapped_address(addr):
    model = blk.Block()
    assert model.read(addr) == (0, True)
    assert model.write(addr, 0xFFFFFFFF)
    assert model.read(blk.ID) == (0x48444310, False)


def test_low_address_bits_ignored():
    model = blk.Block()
    assert model.read(0x003) == (0x48444310, False)
    assert not model.write(0x025, 0x5)
    assert read(model, blk.IRQ_ENABLE) == 0x5
    assert model.read(0x00F) == (0, True)


def test_read_only_and_write_only_registers():
    model = blk.Block()
    send(model, 1, blk.STORE, 0, [[1] * 8])
    model.sync()
    for addr in (blk.ID, blk.STATUS, blk.ENTRY[1]):
        before = read(model, addr)
        assert not model.write(addr, 0)
        assert read(model, addr) == before
    assert read(model, blk.STATUS) == 0x100
    assert read(model, blk.RELEASE) == 0


def test_table_fields_are_seven_bits_and_follow_strobes():
    model = blk.Block()
    assert not model.write(blk.QTHRESH0, 0xFFFFFFFF)
    assert not model.write(blk.QTHRESH1, 0xFFFFFFFF)
    assert read(model, blk.QTHRESH0) == 0x7F7F7F7F
    assert read(model, blk.QTHRESH1) == 0x007F7F7F
    assert not model.write(blk.QLEVEL1, 0x01020304, strb=0x5)
    assert read(model, blk.QLEVEL1) == (values.DEFAULT_LEVELS[5] << 8) | 0x00020004 | (values.DEFAULT_LEVELS[7] << 24)
    assert model.thresholds == [0x7F] * 7


def test_irq_enable_and_status_clear():
    model = worked_model()
    send(model, 0, blk.COMBINE, 0, [[0] * 8])
    send(model, 0, blk.FINAL, 0, [[0] * 8, [0] * 8])
    model.sync()
    assert read(model, blk.IRQ_STATUS) == 0xC
    assert model.irq == 0
    assert not model.write(blk.IRQ_ENABLE, 0xFFFFFFF8)
    assert read(model, blk.IRQ_ENABLE) == 0x8
    assert model.irq == 1
    assert not model.write(blk.IRQ_STATUS, 0x4)
    assert model.irq == 1
    assert not model.write(blk.IRQ_STATUS, 0x8, strb=0x2)
    assert read(model, blk.IRQ_STATUS) == 0x8
    assert not model.write(blk.IRQ_STATUS, 0xFFFFFFFF)
    assert read(model, blk.IRQ_STATUS) == 0
    assert model.irq == 0
    assert not model.write(blk.IRQ_ENABLE, 0x0, strb=0xE)
    assert read(model, blk.IRQ_ENABLE) == 0x8


def test_counters_clear_on_any_strobe_and_saturate():
    model = worked_model()
    model.counters[blk.PACKETS] = 0xFFFFFFFE
    send(model, 0, blk.STORE, 0, [[0] * 8])
    send(model, 1, blk.STORE, 0, [[0] * 8])
    model.sync()
    assert read(model, blk.PACKETS) == 0xFFFFFFFF
    assert not model.write(blk.PACKETS, 0, strb=0)
    assert read(model, blk.PACKETS) == 0xFFFFFFFF
    assert not model.write(blk.PACKETS, 0, strb=0x8)
    assert read(model, blk.PACKETS) == 0


# -----------------------------------------------------------------------------
# Values
# -----------------------------------------------------------------------------
def test_store_output_codes_and_word():
    model = worked_model()

    # 4, -7 and 11 sit on T1 to T3
    out = send(model, 5, blk.STORE, 0, [[-32, -31, 31, 0, 4, -7, 11, 2]], high=3)
    assert out == [0x020B3904001F2121]

    # codes E E 6 0 1 A 3 0, parity 0 over 0x06EE and 1 over 0x03A1
    assert model.banks[0][0x50] == 0x2_03A1_06EE
    model.sync()
    assert entry(model, 5) == 0x00010001

    # levels -33 -33 33 1 5 -8 12 1, output held at 31
    out = send(model, 5, blk.FINAL, 0, [[0] * 8])
    assert out == [0x010C3805011F2121]
    model.sync()
    assert entry(model, 5) == 0
    assert read(model, blk.COMBINED) == 1
    assert read(model, blk.PACKETS) == 2


@pytest.mark.parametrize(
    "shift, lane_values, expected",
    [
        (0, [1, -1, 31, -31, -32, 0, 16, -16], [1, -1, 31, -31, -31, 0, 16, -16]),
        (1, [1, -1, 2, 3, -3, 31, -31, 0], [1, -1, 1, 2, -2, 16, -16, 0]),
        (2, [1, 2, -2, 5, 6, -6, 31, -32], [0, 1, -1, 1, 2, -2, 8, -8]),
        (3, [3, 4, -4, 11, 12, -12, 31, -32], [0, 1, -1, 1, 2, -2, 4, -4]),
    ],
)
def test_output_scaling_rounds_half_up(shift, lane_values, expected):
    model = blk.Block()
    out = send(model, 0, blk.STORE, shift, [lane_values])
    assert out == [blk.pack_bytes([value & 0x3F for value in expected])]


def test_combine_clip_and_saturation():
    model = blk.Block()
    load_table(model, WIDE_TABLE_WORDS)

    out = send(model, 2, blk.STORE, 0, [[31, -31, 1, -1, 0, 5, -5, 20], [8, -8, 16, 7, -32, 3, 15, -16]], high=1)
    assert out == [0x143B05003F01211F, 0x300F032107103808]
    assert model.banks[1][0x20] == 0x1_D42D_35C4

    out = send(model, 2, blk.COMBINE, 1, [[31, -31, -32, 31, 0, 0, 0, 31], [31, -31, 0, 0, 0, 0, 0, 0]])
    assert out == [0x1F2C14000B35211F, 0x211E0A21141F211F]

    out = send(model, 2, blk.COMBINE, 2, [[31, -32, 31, -32, 31, 31, 31, -32], [0] * 8], high=2)
    assert out == [0x182F1F080C34211F, 0x21191421191F211F]
    model.sync()
    assert entry(model, 2) == 0x00030101
    assert read(model, blk.COMBINED) == 2


def test_non_monotonic_table():
    model = blk.Block()
    load_table(model, {blk.QTHRESH0: 0x0A5A0528, blk.QTHRESH1: 0x00147F00,
                       blk.QLEVEL0: 0x07320364, blk.QLEVEL1: 0x7F010900})  # fmt: skip
    send(model, 3, blk.STORE, 0, [[0, 7, 31, -31, 20, -20, 10, 5]])
    assert model.banks[0][0x30] & 0xFFFFFFFF == 0x23C4C421
    out = send(model, 3, blk.FINAL, 0, [[0] * 8])
    assert out == [blk.pack_bytes([3, 31, 0, 0, 0, 0, 7, 31])]


# -----------------------------------------------------------------------------
# Entry decision and commit
# -----------------------------------------------------------------------------
def test_no_copy_and_mismatch():
    model = worked_model()
    out = send(model, 1, blk.COMBINE, 0, [[5] * 8, [-32] * 8])
    assert out == [blk.pack_bytes([5] * 8), blk.pack_bytes([0x21] * 8)]
    model.sync()
    assert entry(model, 1) == 0x00010101

    send(model, 1, blk.COMBINE, 0, [[5] * 8] * 3)
    model.sync()
    assert entry(model, 1) == 0x00010201
    send(model, 1, blk.FINAL, 0, [[5] * 8] * 2)
    model.sync()
    assert entry(model, 1) == 0
    send(model, 1, blk.FINAL, 0, [[5] * 8] * 2)
    model.sync()
    assert read(model, blk.NO_COPY_EVENTS) == 2
    assert read(model, blk.MISMATCH_EVENTS) == 2
    assert read(model, blk.COMBINED) == 0
    assert read(model, blk.PARITY_EVENTS) == 0
    assert read(model, blk.IRQ_STATUS) == 0xC


def test_copies_held_at_15():
    model = worked_model()
    send(model, 4, blk.STORE, 0, [[1] * 8])
    for count in range(2, 18):
        send(model, 4, blk.COMBINE, 0, [[0] * 8])
        model.sync()
        assert entry(model, 4) == 1 | (min(count, 15) << 16)
    assert read(model, blk.COMBINED) == 16


def test_combine_behind_own_store_reads_it():
    model = worked_model()
    send(model, 6, blk.STORE, 0, [[11] * 8])

    # 11 on T3 reads R3 12, plus 1
    out = send(model, 6, blk.COMBINE, 0, [[1] * 8])
    assert out == [blk.pack_bytes([13] * 8)]


# -----------------------------------------------------------------------------
# Framing
# -----------------------------------------------------------------------------
def test_tlast_early():
    model = worked_model()
    send(model, 3, blk.STORE, 0, [[1] * 8])
    out = send(model, 3, blk.COMBINE, 0, [[2] * 8, [3] * 8], nb=4)
    assert out == [blk.pack_bytes([2] * 8), blk.pack_bytes([3] * 8)]
    model.sync()
    assert entry(model, 3) == 0
    assert read(model, blk.FRAME_EVENTS) == 1
    assert read(model, blk.MISMATCH_EVENTS) == 1
    assert read(model, blk.PACKETS) == 2


def test_no_tlast_on_last_packet_beat():
    model = worked_model()
    out = send(model, 4, blk.STORE, 1, [[4] * 8, [5] * 8, [-32] * 8, [7] * 8], nb=2, high=3)
    assert out[0:2] == [blk.pack_bytes([2] * 8), blk.pack_bytes([3] * 8)]
    assert out[2:] == [lane_bytes([-32] * 8, 3), lane_bytes([7] * 8, 3)]
    outside = model.beat(0x7FFFFFFFE, 0x0123456789ABCDEF, 0)
    assert outside == blk.OutputBeat(0x3FFFFE, 0x0123456789ABCDEF, 0)
    model.sync()
    assert entry(model, 4) == 0
    assert read(model, blk.FRAME_EVENTS) == 1
    assert read(model, blk.BEATS_PASSED) == 3


def test_cut_by_another_packet():
    model = worked_model()
    send(model, 5, blk.STORE, 0, [[1] * 8])
    send(model, 5, blk.STORE, 0, [[1] * 8] * 2, nb=4, last=-1)
    assert model.in_flight == 1
    send(model, 6, blk.STORE, 0, [[1] * 8])
    model.sync()
    assert entry(model, 5) == 0
    assert entry(model, 6) == 0x00010001
    assert read(model, blk.FRAME_EVENTS) == 1


def test_cut_by_combine_of_own_process():
    model = worked_model()
    send(model, 7, blk.STORE, 0, [[1] * 8])
    send(model, 7, blk.STORE, 0, [[2] * 8], nb=2, last=-1)
    out = send(model, 7, blk.COMBINE, 0, [[3] * 8])
    assert out == [blk.pack_bytes([3] * 8)]
    model.sync()
    assert read(model, blk.NO_COPY_EVENTS) == 1
    assert entry(model, 7) == 0x00010001


def test_pass_frame():
    model = worked_model()
    send(model, 8, blk.STORE, 0, [[1] * 8])
    out = send(model, 8, blk.PASS, 3, [[-32] * 8, [9] * 8], high=2)
    assert out == [lane_bytes([-32] * 8, 2), lane_bytes([9] * 8, 2)]

    # a PASS frame cut by a COMBINE of its process leaves the entry as it was
    send(model, 8, blk.PASS, 0, [[0] * 8], nb=3, last=-1)
    out = send(model, 8, blk.COMBINE, 0, [[1] * 8])
    assert out == [blk.pack_bytes([2] * 8)]
    model.sync()
    assert read(model, blk.BEATS_PASSED) == 3
    assert read(model, blk.FRAME_EVENTS) == 1
    assert read(model, blk.COMBINED) == 1
    assert entry(model, 8) == 0x00020001


def test_sof_with_tlast_before_last_beat():
    model = worked_model()
    send(model, 9, blk.STORE, 0, [[1] * 8], nb=3)
    model.sync()
    assert entry(model, 9) == 0
    assert read(model, blk.FRAME_EVENTS) == 1


def test_block_fields_read_on_sof_only():
    model = worked_model()
    job = blk.Job(10, blk.STORE, 0, 2)
    model.beat(blk.make_tuser(job, 1), lane_bytes([1] * 8), 0)
    other = blk.Job(3, blk.PASS, 3, 7)
    beat = model.beat(blk.make_tuser(other, 2, sof=False), lane_bytes([-9] * 8), 1)
    assert beat == blk.OutputBeat(4, lane_bytes([-9] * 8), 1)
    model.sync()
    assert entry(model, 10) == 0x00010101


# -----------------------------------------------------------------------------
# Memory and parity
# -----------------------------------------------------------------------------
def test_memory_location():
    assert blk.memory_location(0, 0) == (0, 0)
    assert blk.memory_location(0, 1) == (1, 0)
    assert blk.memory_location(9, 5) == (1, 0x92)
    assert blk.memory_location(15, 31) == (1, 0xFF)


def test_parity_events_and_log():
    model = worked_model()
    send(model, 9, blk.STORE, 0, [[0] * 8, [0] * 8])
    assert model.banks[0][0x90] == 0
    model.sync()

    # one flip in half 0 of beat 0, then one in half 1 of beat 1
    model.flip(0, 0x90, 2)
    model.flip(1, 0x90, 20)
    out = send(model, 9, blk.COMBINE, 0, [[0] * 8, [0] * 8])
    assert out == [blk.pack_bytes([0, 0, 0, 0, 1, 1, 1, 1]), blk.pack_bytes([1, 1, 1, 1, 0, 0, 0, 0])]
    model.sync()
    assert read(model, blk.PARITY_LOG) == 0x80000009
    assert read(model, blk.PARITY_EVENTS) == 2
    assert read(model, blk.IRQ_STATUS) == 0x1
    assert entry(model, 9) == 0x00020101

    # rewritten words read back exact
    out = send(model, 9, blk.COMBINE, 0, [[0] * 8, [0] * 8])
    assert out == [blk.pack_bytes([1] * 8)] * 2
    model.sync()
    assert read(model, blk.PARITY_EVENTS) == 2

    # both halves of one word, logged as half 0 once the log is clear
    assert not model.write(blk.PARITY_LOG, 0x80000000, strb=0x7)
    assert read(model, blk.PARITY_LOG) == 0x80000009
    assert not model.write(blk.PARITY_LOG, 0x80000000)
    assert read(model, blk.PARITY_LOG) == 0x00000009
    model.flip(1, 0x90, 0)
    model.flip(1, 0x90, 16)
    out = send(model, 9, blk.COMBINE, 0, [[0] * 8, [0] * 8])
    assert out == [blk.pack_bytes([1] * 8), blk.pack_bytes([0] * 8)]
    model.sync()
    assert read(model, blk.PARITY_LOG) == 0x80000109
    assert read(model, blk.PARITY_EVENTS) == 4


def test_parity_bit_flip_and_double_flip():
    model = worked_model()
    send(model, 12, blk.STORE, 0, [[0] * 8])
    model.sync()
    model.flip(0, 0xC0, 33)
    out = send(model, 12, blk.COMBINE, 0, [[0] * 8])
    assert out == [blk.pack_bytes([1, 1, 1, 1, 0, 0, 0, 0])]
    model.sync()
    assert read(model, blk.PARITY_LOG) == 0x8001000C

    # two flips in one half pass the check: lane 0 reads code 3, level 12
    model.flip(0, 0xC0, 0)
    model.flip(0, 0xC0, 1)
    out = send(model, 12, blk.FINAL, 0, [[0] * 8])
    assert out == [blk.pack_bytes([12, 1, 1, 1, 1, 1, 1, 1])]
    model.sync()
    assert read(model, blk.PARITY_EVENTS) == 1


def test_words_not_read_without_a_copy():
    model = worked_model()
    model.banks[0][0x10] = 0x3_0000_0001
    model.banks[1][0x10] = 0x1_0000_0000
    send(model, 1, blk.STORE, 0, [[0] * 8], nb=1)
    send(model, 1, blk.FINAL, 0, [[0] * 8] * 2)
    model.sync()
    assert read(model, blk.PARITY_EVENTS) == 0


# -----------------------------------------------------------------------------
# Release
# -----------------------------------------------------------------------------
def test_release_with_nothing_in_flight():
    model = worked_model()
    send(model, 0, blk.STORE, 0, [[1] * 8])
    send(model, 1, blk.STORE, 0, [[1] * 8])
    model.sync()
    assert not model.write(blk.RELEASE, 0)
    assert entry(model, 0) == 0
    assert entry(model, 1) == 0x00010001


def test_release_meets_open_packet():
    model = worked_model()
    send(model, 2, blk.STORE, 0, [[1] * 8])
    model.sync()
    job = blk.Job(2, blk.STORE, 0, 3)
    model.beat(blk.make_tuser(job, DOWN), lane_bytes([3] * 8), 0)
    model.beat(DOWN << 1, lane_bytes([3] * 8), 0)
    model.sync()
    assert not model.write(blk.RELEASE, 2)
    assert read(model, blk.STATUS) == 0x101
    assert entry(model, 2) == 0x00010001
    beat = model.beat(DOWN << 1, lane_bytes([3] * 8), 1)
    assert beat.tdata == lane_bytes([3] * 8)
    model.sync()
    assert entry(model, 2) == 0
    assert read(model, blk.STATUS) == 0
    assert read(model, blk.PACKETS) == 2

    # a packet admitted after the release commits normally
    send(model, 2, blk.STORE, 0, [[3] * 8])
    model.sync()
    assert entry(model, 2) == 0x00010001


def test_release_of_other_process_and_all():
    model = worked_model()
    for proc in range(3):
        send(model, proc, blk.STORE, 0, [[1] * 8])
    send(model, 3, blk.STORE, 0, [[1] * 8] * 3)
    send(model, 3, blk.COMBINE, 0, [[1] * 8] * 2, nb=3, last=-1)
    model.sync()
    assert not model.write(blk.RELEASE, 1)
    assert entry(model, 1) == 0
    assert read(model, blk.STATUS) == 0x301

    assert not model.write(blk.RELEASE, blk.RELEASE_ALL | 3, strb=0x1)
    assert read(model, blk.STATUS) == 0x301
    assert not model.write(blk.RELEASE, blk.RELEASE_ALL, strb=0x2)
    assert read(model, blk.STATUS) == 0x301
    assert not model.write(blk.RELEASE, blk.RELEASE_ALL, strb=0x3)
    assert read(model, blk.STATUS) == 0x101
    assert entry(model, 3) == 0x00010201

    # the open COMBINE keeps its stored copy and its output
    beat = model.beat(DOWN << 1, lane_bytes([1] * 8), 1)
    assert beat.tdata == blk.pack_bytes([2] * 8)
    model.sync()
    assert read(model, blk.STATUS) == 0
    assert read(model, blk.COMBINED) == 1


def test_release_of_open_pass_invalidates_at_its_commit():
    model = worked_model()
    send(model, 5, blk.STORE, 0, [[1] * 8])
    send(model, 5, blk.PASS, 0, [[1] * 8], nb=2, last=-1)
    model.sync()
    assert not model.write(blk.RELEASE, 5)
    assert entry(model, 5) == 0x00010001
    model.beat(0, 0, 1)
    model.sync()
    assert entry(model, 5) == 0


# -----------------------------------------------------------------------------
# Table writes
# -----------------------------------------------------------------------------
def test_table_write_refused_while_in_use():
    model = worked_model()
    send(model, 0, blk.STORE, 0, [[1] * 8])
    model.sync()
    assert model.write(blk.QLEVEL0, 0)
    assert read(model, blk.QLEVEL0) == WORKED_TABLE_WORDS[blk.QLEVEL0]

    assert not model.write(blk.RELEASE, 0)
    send(model, 1, blk.PASS, 0, [[1] * 8], nb=2, last=-1)
    model.sync()
    assert model.write(blk.QTHRESH1, 0, strb=0)
    model.beat(0, 0, 1)
    model.sync()
    assert not model.write(blk.QLEVEL0, 0x01010101)

    # codes 0 to 5 with 4 to 21 on T1 to T5, R0 to R3 now 1
    send(model, 0, blk.STORE, 0, [[1, 4, 7, 11, 15, 21, 0, 0]])
    out = send(model, 0, blk.FINAL, 0, [[0] * 8])
    assert out == [blk.pack_bytes([1, 1, 1, 1, 17, 25, 1, 1])]


# -----------------------------------------------------------------------------
# Reset and case replay
# -----------------------------------------------------------------------------
def test_reset_clears_state_and_keeps_memory():
    model = blk.Block()
    load_table(model, WIDE_TABLE_WORDS)
    send(model, 4, blk.STORE, 0, [[1] * 8])
    assert not model.write(blk.IRQ_ENABLE, 0xF)
    send(model, 4, blk.COMBINE, 0, [[1] * 8] * 2, nb=3, last=-1)
    word = model.banks[0][0x40]
    model.assert_reset()
    assert model.banks[0][0x40] == word
    assert model.expect_lines()[-1] == "X"
    assert model.read(blk.QLEVEL1) == blk.Block().read(blk.QLEVEL1)
    for addr in (blk.STATUS, blk.IRQ_ENABLE, blk.IRQ_STATUS, *blk.COUNTERS, *blk.ENTRY):
        assert model.read(addr) == (0, False)

    # no frame is open, and a COMBINE finds no copy
    beat = model.beat(DOWN << 1, 0xFFFF, 1)
    assert beat.tdata == 0xFFFF
    send(model, 4, blk.COMBINE, 0, [[1] * 8])
    model.sync()
    assert read(model, blk.NO_COPY_EVENTS) == 1
    assert read(model, blk.BEATS_PASSED) == 1


def test_timed_commands_need_a_sync_point():
    model = blk.Block()
    send(model, 0, blk.STORE, 0, [[1] * 8])
    assert model.read(blk.ID) == (0x48444310, False)
    for command in (lambda: model.read(blk.PACKETS), lambda: model.write(blk.RELEASE, 0),
                    lambda: model.flip(0, 0, 0), lambda: model.write(blk.QLEVEL0, 0)):  # fmt: skip
        with pytest.raises(blk.TimingError):
            command()
    model.sync()
    assert model.read(blk.PACKETS) == (1, False)


def test_replay_checks_apb_lines():
    stim = [
        "# sample",
        f"B {blk.make_tuser(blk.Job(1, blk.STORE, 0, 1), 3):09x} 0000000000000001 1",
        "S",
        "R 084 00010001 ffffffff",
        "WE 00c 00000000",
        "RE 0c0",
        "X 4",
        "R 040 00000000 ffffffff",
        "D 3",
        "T 1",
    ]
    model = blk.replay(stim)
    assert model.expect_lines() == ["O 000007 0000000000000001 1", "X"]
    with pytest.raises(blk.CaseError):
        blk.replay(stim[:3] + ["R 084 00000000 00000001"])
    with pytest.raises(blk.CaseError):
        blk.replay(["W 00c 00000000"])


def test_replay_of_a_reset_at_an_edge_checks_its_listed_writes():
    sof = blk.make_tuser(blk.Job(2, blk.STORE, 0, 2), DOWN)
    stim = ["S", f"B {sof:09x} {lane_bytes([3] * 8):016x} 0", f"B {DOWN << 1:09x} {lane_bytes([-9] * 8):016x} 1"]
    model = blk.replay(stim)
    assert [(bank, word) for bank, word, _ in model.writes] == [(0, 0x20), (1, 0x20)]
    words = [value for _, _, value in model.writes]
    listed = [f"M {bank:d} {word:02x} {value:09x}" for bank, word, value in model.writes]

    # the words survive the reset, and nothing else does
    model = blk.replay(stim + listed + ["XE 0 2 3", "R 040 00000000 ffffffff", "R 088 00000000 ffffffff"])
    assert model.expect_lines()[-1] == "X"
    assert [model.banks[0][0x20], model.banks[1][0x20]] == words

    wrong = listed[1].split()
    wrong[3] = f"{int(wrong[3], 16) ^ 1:09x}"
    for lines in (listed[:1] + ["XE 0 2 3"], [listed[0], " ".join(wrong), "XE 0 2 3"], listed + ["S"], listed):
        with pytest.raises(blk.CaseError):
            blk.replay(stim + lines)


def generated_folders():
    root = Path(__file__).resolve().parents[2] / "tests" / "cases" / "comb"
    for stim in sorted(root.glob("*/stim.txt")):
        if "Generated by dv/model/comb/cases.py" in stim.read_text().split("\n", 2)[1]:
            yield stim.parent


@pytest.mark.parametrize("folder", list(generated_folders()), ids=lambda folder: folder.name)
def test_written_cases_match_the_model(folder):
    model = blk.replay((folder / "stim.txt").read_text().splitlines())
    expect = [line for line in (folder / "expect.txt").read_text().splitlines() if not line.startswith("#")]
    assert model.expect_lines() == expect
