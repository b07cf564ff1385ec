# =============================================================================
# test_comb_system.py : buffer and decoder chain, recomputed apart
# =============================================================================

from pathlib import Path

import pytest

from model import block as osd_block
from model import decoder as dec
from model.comb import system, values
from model.grand import block as grand_block

CASE_DIR = Path(__file__).resolve().parents[2] / "tests" / "cases" / "comb_chain"
STORE = 1
FINAL = 3

# Copies of each case file recomputed here, from its first beat on
FILE_COPIES = 40


# -----------------------------------------------------------------------------
# Value rules, one lane at a time
# -----------------------------------------------------------------------------
def signed_lane(byte):
    value = byte & 0x3F
    return value - 64 if value & 0x20 else value


def stored_value(value):
    """Decompressed code of a STORE sum under the reset table."""
    magnitude = abs(value)
    level = sum(threshold <= magnitude for threshold in values.DEFAULT_THRESHOLDS)
    stored = values.DEFAULT_LEVELS[level]
    return -stored if value < 0 else stored


def scaled(value, shift):
    half = (1 << shift) >> 1
    magnitude = min(31, (abs(value) + half) >> shift)
    return -magnitude if value < 0 else magnitude


def copy_outputs(sends):
    """Decoder input values of each copy: y(v') after STORE, y(clip(d + v')) after FINAL."""
    stored = {}
    outputs = []
    for op, proc, shift, soft in sends:
        clamped = [max(value, -31) for value in soft]
        if op == STORE:
            stored[proc] = [stored_value(value) for value in clamped]
            total = clamped
        else:
            total = [max(-127, min(127, d + v)) for d, v in zip(stored.pop(proc), clamped)]
        outputs.append([scaled(value, shift) for value in total])
    return outputs


# -----------------------------------------------------------------------------
# Chains built by the generator
# -----------------------------------------------------------------------------
def decode_again(chain, job, soft):
    if chain.decoder is system.OSD:
        fresh = dec.Job(word=job.word, params=job.params, mag_bits=job.mag_bits,
                        sat_limit=job.sat_limit, soft=list(soft))
        return dec.decode(fresh, chain.case.block.memories)[0]
    fresh = grand_block.Job(word=job.word, n=job.n, r=job.r, sat_limit=job.sat_limit, soft=list(soft))
    return grand_block.decode_job(fresh, chain.case.block.memory)[0]


@pytest.mark.parametrize("build", [system.golay_hdo, system.grand_hdo], ids=["golay_hdo", "grand_hdo"])
def test_chain_inputs_follow_value_rules(build):
    chain = build(frames=10)
    block = chain.case.block
    assert len(chain.sent) == len(block.jobs) == len(block.results) == 20
    assert sum(op == FINAL for op, _, _, _ in chain.sent) == 10

    stored = {}
    for sent, job, result, wanted in zip(chain.sent, block.jobs, block.results, copy_outputs(chain.sent)):
        op, proc, shift, soft = sent
        assert list(job.soft) == wanted

        # The value module gives the same decoder input
        clamped = values.clamp_input(soft)
        if op == STORE:
            total = clamped
            stored[proc] = values.decompress(values.compress(clamped))
        else:
            total = values.combine(stored.pop(proc), soft)
        assert values.output_value(total, shift).tolist() == wanted

        assert decode_again(chain, job, wanted).expect_line() == result.expect_line()


def test_combining_lowers_frame_errors():
    chain = system.golay_hdo()
    assert chain.errors[FINAL] < chain.errors[STORE]


# -----------------------------------------------------------------------------
# Case files
# -----------------------------------------------------------------------------
def content_lines(path):
    return [line.split() for line in path.read_text().splitlines() if line.strip() and not line.startswith("#")]


def replay_case(folder, copies):
    """Decoder results of the first copies of a case, the buffer done by the rules above."""
    plusargs = [fields[0] for fields in content_lines(folder / "plusargs.txt")]
    if "+decoder=hdo_top" in plusargs:
        model, tuser_bits = osd_block.Block(), 22
    else:
        assert "+decoder=hdo_grand_top" in plusargs
        model, tuser_bits = grand_block.Block(), 17

    sends = []
    beats = []
    for fields in content_lines(folder / "stim.txt"):
        if fields[0] in ("W", "WE"):
            assert model.write(int(fields[1], 16), int(fields[2], 16)) == (fields[0] == "WE")
        elif fields[0] == "B":
            tuser, tdata, tlast = (int(field, 16) for field in fields[1:])
            if tuser & 1:
                if len(sends) == copies:
                    break
                sends.append(((tuser >> 26) & 3, (tuser >> 22) & 0xF, (tuser >> 28) & 3, []))
                beats.append([])
            sends[-1][3].extend(signed_lane(tdata >> (8 * lane)) for lane in range(8))
            beats[-1].append((tuser & ((1 << tuser_bits) - 1), tlast))

    for frame, outputs in zip(beats, copy_outputs(sends)):
        for index, (tuser, tlast) in enumerate(frame):
            tdata = sum((value & 0x3F) << (8 * lane) for lane, value in enumerate(outputs[8 * index : 8 * index + 8]))
            model.beat(tdata, tlast, tuser)
    return [result.expect_line() for result in model.results]


@pytest.mark.parametrize("name", ["golay_hdo", "grand_hdo"])
def test_case_file_results(name):
    folder = CASE_DIR / name
    expected = [" ".join(fields) for fields in content_lines(folder / "expect.txt")]
    assert len(expected) == 200
    assert replay_case(folder, FILE_COPIES) == expected[:FILE_COPIES]
