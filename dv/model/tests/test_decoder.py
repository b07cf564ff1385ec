# =============================================================================
# test_decoder.py : decoding rules against exhaustive ML
# =============================================================================

import numpy as np
import pytest

from model import block as blk
from model import channel, codes, gen_cases, patterns
from model import decoder as dec


def make_memories(code, table):
    memories = dec.Memories()
    for row, value in enumerate(code.rows):
        memories.write(0, row, value)
    padded = table + [0] * (-len(table) % 4)
    for word in range(len(padded) // 4):
        data = 0
        for lane in range(4):
            data |= padded[4 * word + lane] << (32 * lane)
        memories.write(dec.MEM_PATTERN, word, data)
    return memories


def run(code, memories, soft, budget, stop, mag_bits=5, sat_limit=255):
    job = dec.Job(
        word=dec.JobWord(slot=0, budget=budget, stop=stop, tag=0),
        params=dec.SlotParams(n=code.n, k=code.k, d=code.d, base=0),
        mag_bits=mag_bits,
        sat_limit=sat_limit,
        soft=list(soft),
    )
    return dec.decode(job, memories)


def frames(code, count, seed, ebnos=(1, 2, 3, 4, 5)):
    per_step = count // len(ebnos)
    batches = []
    for ebno in ebnos:
        link = channel.Channel(code.n, code.k, ebno, seed + ebno)
        rng = np.random.default_rng(seed - ebno)
        words = code.encode_array(rng.integers(0, 2, size=(per_step, code.k)))
        batches.append(link.transmit(words))
    return np.vstack(batches)


# -----------------------------------------------------------------------------
# Best and runner-up
# -----------------------------------------------------------------------------
def test_runner_up_within_group():
    tracker = dec.Tracker()
    for index, lam in enumerate([30, 45, 40, 80]):
        tracker.offer(index, lam)
    assert (tracker.best, tracker.runner, tracker.margin) == (30, 40, 10)


def test_ties_go_to_earlier_pattern():
    tracker = dec.Tracker()
    for index, lam in enumerate([50, 20, 20, 35]):
        tracker.offer(index, lam)
    assert (tracker.best_index, tracker.best, tracker.runner) == (1, 20, 20)


def test_single_candidate_has_no_runner():
    tracker = dec.Tracker()
    tracker.offer(0, 12)
    assert tracker.runner is None and tracker.margin == 0


# -----------------------------------------------------------------------------
# Re-encoding and certification
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("name", ["hamming74", "bch15", "golay24", "qr48", "ebch128"])
def test_message_reencodes_to_codeword(name):
    code = codes.get(name)
    table = patterns.read_table(name)
    memories = make_memories(code, table[:64])
    for soft in frames(code, 40, seed=40):
        result, _ = run(code, memories, soft, min(64, len(table)), dec.STOP_OFF)
        assert code.encode(result.message) == result.codeword
        assert result.metric == dec.metric(result.codeword, dec.split(soft, code.n))


@pytest.mark.parametrize("mag_bits", [3, 4, 5])
@pytest.mark.parametrize("stop", [dec.STOP_BGWG, dec.STOP_GMD], ids=["bgwg", "gmd"])
@pytest.mark.parametrize("name", ["bch15", "golay24"])
def test_certified_equals_ml(name, stop, mag_bits):
    code = codes.get(name)
    table = patterns.read_table(name)
    budget = min(128, len(table))
    memories = make_memories(code, table[:budget])
    book = codes.codebook(code)
    # The quantizer puts the largest magnitude of most frames near full
    # scale, so GMD rarely fires below 7 dB and its frames reach 11 dB
    ebnos = (1, 2, 3, 4, 5) if stop == dec.STOP_BGWG else (1, 3, 5, 7, 8, 9, 10, 11)
    soft = frames(code, 400, seed=100 + mag_bits, ebnos=ebnos)
    best, _, unique = dec.ml_decode(book, soft)

    certified = 0
    for index, frame in enumerate(soft):
        result, _ = run(code, memories, frame, budget, stop, mag_bits)
        if result.stop_fired:
            certified += 1
            assert unique[index]
            assert result.codeword == codes.bits_to_int(book[best[index]])
    assert certified >= 30


# -----------------------------------------------------------------------------
# GMD rule
# -----------------------------------------------------------------------------
def test_gmd_scale_is_largest_magnitude_of_frame():
    # 10 * 16 < 240, where a full scale of 31 would give 496
    code = codes.golay24()
    word = code.encode(0x5A3)
    soft = gen_cases.codeword_frame(word, [10] * 24)
    symbols = dec.split(soft, 24)
    assert symbols.mag_max == 10 and symbols.mag_sum == 240
    assert dec.gmd_certifies(0, symbols, code.d)

    memories = make_memories(code, patterns.read_table("golay24")[:16])
    result, _ = run(code, memories, soft, 16, dec.STOP_GMD)
    assert result.stop_fired and result.patterns == 1 and result.codeword == word

    soft[5] = 31 if soft[5] > 0 else -31
    assert dec.split(soft, 24).mag_max == 31
    assert not dec.gmd_certifies(0, dec.split(soft, 24), code.d)


def test_gmd_is_strict():
    # Four sign errors of equal magnitude on an octad tie two codewords, and
    # A * (n - d) then equals M - 2 * lambda exactly
    code = codes.golay24()
    book = codes.codebook(code)
    octad = next(codes.bits_to_int(row) for row in book if row.sum() == 8)
    positions = [p for p in range(24) if (octad >> p) & 1]
    soft = [7] * 24
    for p in positions[:4]:
        soft[p] = -7
    symbols = dec.split(soft, 24)
    assert symbols.mag_max * (24 - code.d) == symbols.mag_sum - 2 * 28
    assert not dec.gmd_certifies(28, symbols, code.d)
    assert dec.gmd_certifies(27, symbols, code.d)

    memories = make_memories(code, patterns.read_table("golay24")[:128])
    result, _ = run(code, memories, soft, 128, dec.STOP_GMD)
    assert not result.stop_fired and result.metric == 28

    soft[positions[3]] = 7
    result, _ = run(code, memories, soft, 128, dec.STOP_GMD)
    assert result.stop_fired and result.codeword == 0 and result.metric == 21


@pytest.mark.parametrize("name", ["hamming74", "golay24"])
def test_gmd_never_certifies_at_zero_magnitude(name):
    code = codes.get(name)
    symbols = dec.split([0] * code.n, code.n)
    assert symbols.mag_max == 0
    for d in range(1, code.n - code.k + 2):
        assert not dec.gmd_certifies(0, symbols, d)
    memories = make_memories(code, patterns.read_table(name)[:16])
    budget = min(16, len(patterns.read_table(name)))
    result, _ = run(code, memories, [0] * code.n, budget, dec.STOP_GMD)
    assert not result.stop_fired and result.patterns == budget and result.metric == 0


@pytest.mark.parametrize("d", [1, 128])
def test_gmd_bound_past_13_bits(d):
    # One positive symbol ranks first among equal magnitudes, so the base
    # codeword is all zeros against 127 negative symbols. M - 2 * lambda is
    # then negative, and at d = 1 the sum A * (n - d) + 2 * lambda needs 14
    # bits, so a compare kept to 13 bits in either form would certify it.
    code = gen_cases.repetition128(d)
    soft = [31] + [-31] * 127
    symbols = dec.split(soft, 128)
    base_metric = 127 * 31
    scaled = 31 * (128 - d)
    assert symbols.mag_max == 31 and symbols.mag_sum == 3968
    assert symbols.mag_sum - 2 * base_metric < 0
    assert scaled < (symbols.mag_sum - 2 * base_metric) % (1 << 13)
    if d == 1:
        assert (scaled + 2 * base_metric) % (1 << 13) < symbols.mag_sum
    assert not dec.gmd_certifies(base_metric, symbols, d)

    memories = make_memories(code, [0, 1])
    result, _ = run(code, memories, soft, 2, dec.STOP_GMD)
    assert result.trace[0][0] == base_metric and result.trace[0][1]
    assert result.codeword == (1 << 128) - 1 and result.metric == 31
    # Only the all-ones word at the true distance clears the bound
    assert result.stop_fired == (d == 128)
    assert result.patterns == 2


def test_stop_off_never_certifies():
    code = codes.golay24()
    memories = make_memories(code, patterns.read_table("golay24")[:16])
    for soft in frames(code, 20, seed=7):
        result, _ = run(code, memories, soft, 16, dec.STOP_OFF)
        assert not result.stop_fired and result.patterns == 16
        assert result.outcome == dec.OUTCOME_EXHAUSTED


# -----------------------------------------------------------------------------
# Errors and ECC events
# -----------------------------------------------------------------------------
def test_rank_shortfall():
    code = codes.hamming74()
    rows = code.rows[:3] + [code.rows[0]]
    memories = dec.Memories()
    for row, value in enumerate(rows):
        memories.write(0, row, value)
    result, _ = run(code, memories, [10] * 7, 1, dec.STOP_OFF)
    assert result.cause == dec.CAUSE_RANK and result.outcome == dec.OUTCOME_ERROR


def test_generator_flip_is_corrected_and_logged():
    code = codes.golay24()
    memories = make_memories(code, patterns.read_table("golay24")[:16])
    soft = frames(code, 5, seed=8)[4]
    clean, _ = run(code, memories, soft, 16, dec.STOP_OFF)
    memories.flip(0, 3, 17)
    result, events = run(code, memories, soft, 16, dec.STOP_OFF)
    assert result.status() == clean.status() and result.codeword == clean.codeword
    assert len(events) == 1
    assert (events[0].memory, events[0].address, events[0].uncorrectable) == (0, 3, False)


def test_generator_double_flip_ends_job():
    code = codes.golay24()
    memories = make_memories(code, patterns.read_table("golay24")[:16])
    memories.flip(0, 5, 1)
    memories.flip(0, 5, 130)
    result, events = run(code, memories, [9] * 24, 16, dec.STOP_OFF)
    assert result.cause == dec.CAUSE_CODE_MEM and result.beats() == [result.status()]
    assert [event.uncorrectable for event in events] == [True]


def test_pattern_event_past_stop_is_dropped():
    code = codes.golay24()
    memories = make_memories(code, patterns.read_table("golay24")[:16])
    soft = [30] * 24
    result, _ = run(code, memories, soft, 16, dec.STOP_GMD)
    assert result.certified_index == 0
    memories.flip(dec.MEM_PATTERN, 0, 30 + 3)
    _, events = run(code, memories, soft, 16, dec.STOP_GMD)
    assert events == []
    _, events = run(code, memories, soft, 16, dec.STOP_OFF)
    assert [(event.address, event.uncorrectable) for event in events] == [(1, False)]


def test_uncorrectable_pattern_after_certification_is_ignored():
    code = codes.golay24()
    memories = make_memories(code, patterns.read_table("golay24")[:16])
    memories.flip(dec.MEM_PATTERN, 1, 0)
    memories.flip(dec.MEM_PATTERN, 1, 1)
    result, events = run(code, memories, [30] * 24, 16, dec.STOP_GMD)
    assert result.stop_fired and events == []
    result, events = run(code, memories, [30] * 24, 16, dec.STOP_OFF)
    assert result.cause == dec.CAUSE_PATTERN_MEM
    assert [(event.address, event.uncorrectable) for event in events] == [(4, True)]


# -----------------------------------------------------------------------------
# Stream framing
# -----------------------------------------------------------------------------
def golay_block():
    block = blk.Block()
    code = codes.golay24()
    block.write(blk.SLOT_GEOM[0], blk.geom_word(24, 12, 8))
    for row, value in enumerate(code.rows):
        block.memories.write(0, row, value)
    block.write(blk.SLOT_CTRL[0], 1)
    return block


def beats(word, count, last_at):
    return [(0x1010101010101010, int(beat == last_at), word.tuser() if beat == 0 else 0)
            for beat in range(count)]


def test_frame_length_errors():
    block = golay_block()
    word = dec.JobWord(slot=0, budget=1, stop=0, tag=1)
    for beat in beats(word, 2, 1):
        block.beat(*beat)
    for beat in beats(word, 3, 3) + [(0, 1, 0)]:
        block.beat(*beat)
    for beat in beats(word, 2, 5) + beats(word, 3, 2):
        block.beat(*beat)
    causes = [result.cause for result in block.results]
    assert causes == [dec.CAUSE_LENGTH, dec.CAUSE_LENGTH, dec.CAUSE_LENGTH, dec.CAUSE_NONE]
    assert block.beats_discarded == 1


def test_configuration_errors():
    block = golay_block()
    for word in [dec.JobWord(1, 1, 0, 0), dec.JobWord(0, 1, 3, 0), dec.JobWord(0, 1024, 0, 0)]:
        for beat in beats(word, 3, 2):
            block.beat(*beat)
    block.write(blk.SLOT_CTRL[0], 0)
    block.write(blk.SLOT_BASE[0], 4)
    block.write(blk.SLOT_CTRL[0], 1)
    for beat in beats(dec.JobWord(0, 1021, 0, 0), 3, 2):
        block.beat(*beat)
    causes = [result.cause for result in block.results]
    assert causes == [dec.CAUSE_CONFIG, dec.CAUSE_CONFIG, dec.CAUSE_NONE, dec.CAUSE_CONFIG]
