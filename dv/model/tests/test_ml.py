# =============================================================================
# test_ml.py : case results against re-encoding and exhaustive ML
# =============================================================================

import collections

import numpy as np
import pytest

from model import channel, codes, gen_ml, patterns, sizing
from model import decoder as dec

FOLDERS = gen_ml.case_folders()
CERT_FOLDERS = gen_ml.case_folders("cert_")


# -----------------------------------------------------------------------------
# Every case
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("folder", FOLDERS, ids=[folder.name for folder in FOLDERS])
def test_message_reencodes_to_codeword(folder):
    jobs = gen_ml.read_jobs(folder)
    expected = gen_ml.read_expect(folder)
    assert len(jobs) == len(expected), "one expected result per start of frame"
    for index, (job, result) in enumerate(zip(jobs, expected)):
        assert result.decoded == (result.outcome != dec.OUTCOME_ERROR), f"result {index}"
        if not result.decoded:
            continue
        assert (result.status >> 8) & 1 == job.slot, f"result {index}"
        assert result.codeword >> job.n == 0, f"result {index}: codeword above n"
        assert result.message >> job.k == 0, f"result {index}: message above k"
        assert result.message == result.codeword & ((1 << job.k) - 1), f"result {index}"
        assert gen_ml.encode(job.rows, result.message) == result.codeword, f"result {index}"


def test_every_outcome_is_expected_somewhere():
    found = collections.Counter()
    for tally in gen_ml.outcome_report().values():
        found.update(tally)
    for name in gen_ml.OUTCOME_NAMES:
        assert found[name] > 0, f"no case expects the outcome {name}"


# -----------------------------------------------------------------------------
# Certification and near-ML acceptance
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("folder", CERT_FOLDERS, ids=[folder.name for folder in CERT_FOLDERS])
def test_certified_frames_equal_ml(folder):
    counts = gen_ml.cert_report(folder)
    totals = gen_ml.cert_totals(counts)
    assert sorted(totals) == list(gen_ml.CERT_MAG_BITS)
    for mag_bits, tally in totals.items():
        assert tally["certified"] >= gen_ml.CERT_MIN_CERTIFIED, f"B = {mag_bits}"
        assert tally["certified not ML"] == 0, f"B = {mag_bits}"
    for ebno in (1, 3, 5):
        for mag_bits in gen_ml.CERT_MAG_BITS:
            assert counts[(mag_bits, ebno)]["frames"] == gen_ml.CERT_POINT_FRAMES


def test_certification_cases_exist():
    names = {folder.name for folder in CERT_FOLDERS}
    assert names == {"cert_golay_bgwg", "cert_golay_gmd", "cert_bch15_bgwg", "cert_bch15_gmd"}


def test_near_ml_frame_errors():
    report = gen_ml.ml_report()
    assert report["frames"] == gen_ml.ML_FRAMES
    assert report["ml_errors"] > 0
    assert report["decoder_errors"] <= gen_ml.ML_LIMIT * report["ml_errors"], report
    assert report["decoder_errors"] <= gen_ml.ML_LIMIT * report["ml_expected"], report


def test_ml_tie_readings():
    # All-zero magnitudes tie every word. Three equal flips stay nearest to
    # the sent word, and five are covered by an octad, which is then nearer.
    code = codes.golay24()
    sent = np.zeros((1, code.n), dtype=np.int64)
    errors = gen_ml.ml_errors(code, sent, np.zeros((1, code.n), dtype=np.int64))
    assert errors["tied"][0] and not errors["strict"][0]
    assert errors["expected"][0] == pytest.approx(4095 / 4096)
    for flips, expect in ((3, False), (5, True)):
        soft = np.full((1, code.n), 10, dtype=np.int64)
        soft[0, :flips] = -10
        errors = gen_ml.ml_errors(code, sent, soft)
        assert errors["first"][0] == errors["strict"][0] == expect
        assert errors["expected"][0] == float(expect)


# -----------------------------------------------------------------------------
# Sizing
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("name", ["bch15", "golay24", "qr48"])
def test_sizing_search_matches_decoder(name):
    code = codes.get(name)
    table = patterns.read_table(name)
    search = sizing.Search(code, table)
    memories = dec.Memories()
    for row, value in enumerate(code.rows):
        memories.write(0, row, value)
    padded = table + [0] * (-len(table) % 4)
    for word in range(len(padded) // 4):
        memories.write(dec.MEM_PATTERN, word,
                       sum(padded[4 * word + lane] << (32 * lane) for lane in range(4)))
    budgets = [1, 4, 8, 24, 96, len(table)]
    link = channel.Channel(code.n, code.k, 2.0, 17)
    sent = code.encode_array(np.random.default_rng(18).integers(0, 2, size=(20, code.k)))
    for soft in link.transmit(sent):
        words, metrics, _, _ = search.candidates(soft)
        chosen = sizing.best_by_budget(metrics, budgets)
        for budget, index in zip(budgets, chosen):
            job = dec.Job(word=dec.JobWord(0, budget, dec.STOP_OFF, 0),
                          params=dec.SlotParams(code.n, code.k, code.d, 0),
                          mag_bits=sizing.MAG_BITS, sat_limit=255, soft=list(soft))
            result, _ = dec.decode(job, memories)
            assert codes.bits_to_int(words[index].astype(np.uint8)) == result.codeword
            assert metrics[index] == result.metric


def test_loss_of_a_shifted_curve():
    # an uncoded curve moved right by 0.3 dB loses about 0.3 dB in every band
    for low in (1, 2, 3):
        loss = sizing.delta_db(sizing.uncoded_ber(low), sizing.uncoded_ber(low + 1),
                               sizing.uncoded_ber(low - 0.3), sizing.uncoded_ber(low + 0.7))
        assert loss == pytest.approx(0.3, abs=0.03)
    assert sizing.delta_db(1e-3, 1e-4, 1e-3, 1e-4) == 0.0
    assert sizing.delta_db(0.0, 1e-4, 1e-3, 1e-4) is None


def test_uncoded_inverse():
    for ebno in (0.0, 2.5, 7.0):
        assert sizing.uncoded_ebno(sizing.uncoded_ber(ebno)) == pytest.approx(ebno, abs=1e-6)


def test_sized_budgets_fit_their_tables():
    for name, budget in sizing.BUDGETS.items():
        assert 1 <= budget <= len(patterns.read_table(name))
