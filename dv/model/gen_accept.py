#!/usr/bin/env python3
# =============================================================================
# gen_accept.py : (128,64) acceptance and top-level corner cases
# =============================================================================

import argparse
import sys
from pathlib import Path

import numpy as np

# Run as a script, the repository root goes on the path rather than dv/,
# whose folders would shadow installed modules of the same name.
if __package__ in (None, ""):
    sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
    __package__ = "dv.model"

from . import block as blk  # noqa: E402
from . import codes, patterns  # noqa: E402
from . import decoder as dec  # noqa: E402
from .gen_cases import CASE_DIR, STOP_LABELS, Case, random_frames, sweep_frames  # noqa: E402

GENERATOR = "dv/model/gen_accept.py"

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
LATENCY_TARGET = 640
INTERVAL_TARGET = 300
TARGET_ARGS = f"+src_gap=0 +sink_stall=0 +max_latency={LATENCY_TARGET} +max_interval={INTERVAL_TARGET}"

# An APB transfer takes at least three cycles in the testbench. A read group
# is an address write, four read commands and four data reads.
APB_COMMANDS_PER_GROUP = 4
APB_GROUP_MIN_CYCLES = 3 * (1 + APB_COMMANDS_PER_GROUP + 4)

MIXED_BUDGETS = (1, 2, 3, 4, 5, 8, 13, 32, 64, 100, 128, 255, 256, 257, 512, 777, 1000, 1023, 1024)
MIXED_CONFIGS = ((5, 0xFF), (5, 0xFF), (4, 1), (3, 0xFF))
STOPS = (dec.STOP_OFF, dec.STOP_BGWG, dec.STOP_GMD)


class AcceptCase(Case):
    # Every decoded message must re-encode to its codeword
    def send(self, soft, slot, budget, stop, note=None):
        assert 1 <= budget <= dec.PATTERNS
        result = super().send(soft, slot, budget, stop, note)
        if result is not None and not result.is_error:
            params = self.block.slots[slot].params
            word = 0
            for row in range(params.k):
                if (result.message >> row) & 1:
                    word ^= self.block.memories.read_row(slot, row).data
            assert word & ((1 << params.n) - 1) == result.codeword
        return result

    def save(self, directory=CASE_DIR):
        folder = super().save(directory)
        for path in folder.iterdir():
            text = path.read_text().replace("dv/model/gen_cases.py", GENERATOR, 1)
            path.write_text(text)
        return folder


def ebch128_setup(case, table=None, mag_bits=5, sat_limit=0xFF, slot=0, base=0):
    code = codes.get("ebch128")
    if (mag_bits, sat_limit) != (5, 0xFF):
        case.set_config(mag_bits, sat_limit)
    case.load_slot(slot, code, base)
    case.load_patterns(base, patterns.read_table("ebch128") if table is None else table)
    return code


def job_for(case, slot, budget, stop, soft):
    return dec.Job(word=dec.JobWord(slot, budget, stop, 0), params=case.block.slots[slot].params,
                   mag_bits=case.block.mag_bits, sat_limit=case.block.sat_limit, soft=list(soft))


def model_decode(case, slot, budget, stop, soft):
    result, _ = dec.decode(job_for(case, slot, budget, stop, soft), case.block.memories)
    return result


# -----------------------------------------------------------------------------
# Acceptance run
# -----------------------------------------------------------------------------
def accept_mixed(index, mag_bits, sat_limit, count=500):
    seed = 3000 + 10 * index
    case = AcceptCase(f"accept_ebch128_mixed_{index}",
                      f"(128,64) acceptance, mixed budgets and stop rules, B = {mag_bits}, "
                      f"SAT_LIMIT = {sat_limit}", seed=seed)
    code = ebch128_setup(case, mag_bits=mag_bits, sat_limit=sat_limit)
    for ebno, soft in sweep_frames(code, count, seed):
        budget = int(case.rng.choice(MIXED_BUDGETS))
        stop = int(case.rng.choice(STOPS))
        case.send(soft, 0, budget, stop)
    case.sync()
    case.read(blk.RESULTS)
    return case


def accept_full(index, count=500):
    seed = 3500 + 10 * index
    case = AcceptCase(f"accept_ebch128_full_{index}",
                      "(128,64) acceptance, budget 1,024, stop off, latency and rate", seed=seed)
    case.plusargs = TARGET_ARGS
    code = ebch128_setup(case)
    for ebno, soft in sweep_frames(code, count, seed):
        case.send(soft, 0, 1024, dec.STOP_OFF)
    case.sync()
    case.read(blk.RESULTS)
    return case


def accept_apb(count=200):
    """Full-budget stretch with APB memory reads running beside it."""
    seed = 3900
    case = AcceptCase("accept_ebch128_apb",
                      "(128,64) latency and rate with APB memory reads while decoding", seed=seed)
    case.plusargs = TARGET_ARGS
    case.notes.append("APB takes a memory port at most once in 16 cycles while the decoder reads it,")
    case.notes.append(f"and the targets of {LATENCY_TARGET} cycles and {INTERVAL_TARGET} cycles a frame "
                      "must hold with that loss.")
    code = ebch128_setup(case)
    case.load_slot(1, code, 0)
    for ebno, soft in sweep_frames(code, count, seed):
        case.send(soft, 0, 1024, dec.STOP_OFF)

    # Read commands follow one another so that APB asks for a port as often
    # as it can. Groups rotate over the pattern table (twice), the idle slot
    # and the decoding slot, and outlast the decoding at the targets.
    case.comment("memory reads while the frames decode")
    groups = (count * INTERVAL_TARGET + 2 * LATENCY_TARGET) // APB_GROUP_MIN_CYCLES
    for step in range(groups):
        memory = (dec.MEM_PATTERN, 1, dec.MEM_PATTERN, 0)[step % 4]
        address = (step * 37) % (256 if memory == dec.MEM_PATTERN else 64)
        case.write(blk.MEM_ADDR, address | (memory << 16))
        for _ in range(APB_COMMANDS_PER_GROUP):
            case.write(blk.MEM_CMD, blk.CMD_READ)
        for addr in blk.MEM_DATA:
            case.read(addr)
    case.sync()
    case.read(blk.MEM_STATUS)
    case.read(blk.RESULTS)
    return case


# -----------------------------------------------------------------------------
# (128,64) corners
# -----------------------------------------------------------------------------
def corner_magnitudes():
    case = AcceptCase("corner_ebch128_magnitudes", "(128,64) with equal and zero magnitudes", seed=3100)
    code = ebch128_setup(case)
    rng = np.random.default_rng(3101)

    case.comment("every magnitude equal")
    for value in (17, -17, 31, 1):
        for stop in STOPS:
            case.send([value] * 128, 0, 1024, stop)
    for stop in STOPS:
        case.send([int(v) for v in rng.choice((-12, 12), size=128)], 0, 1024, stop)
    word = code.encode(0x0123456789ABCDEF)
    for stop in STOPS:
        case.send([-9 if (word >> p) & 1 else 9 for p in range(128)], 0, 1024, stop)

    case.comment("every magnitude zero")
    for stop in STOPS:
        case.send([0] * 128, 0, 1024, stop)

    case.comment("zeros in every third position, and more zeros than n - k")
    mixed = [0 if p % 3 == 0 else (12 if p % 2 else -12) for p in range(128)]
    for stop in STOPS:
        case.send(mixed, 0, 1024, stop)
    for ebno, soft in sweep_frames(code, 12, 3102, low=3, high=8):
        soft = list(soft)
        for p in rng.choice(128, size=80, replace=False):
            soft[int(p)] = 0
        case.send(soft, 0, 1024, STOPS[len(case.block.results) % 3])

    case.comment("noisy frames with a few zeros")
    for ebno, soft in sweep_frames(code, 15, 3103):
        soft = list(soft)
        for p in rng.choice(128, size=10, replace=False):
            soft[int(p)] = 0
        case.send(soft, 0, 1024, STOPS[len(case.block.results) % 3])
    case.sync()
    return case


def parity_support(code, column):
    return {row for row, value in enumerate(code.rows) if (value >> column) & 1}


def deferred_ranks(case, soft):
    job = job_for(case, 0, 1, dec.STOP_OFF, soft)
    symbols = dec.split(job.soft, 128)
    order = dec.rank(symbols.mag, job.mag_bits)
    rows = [case.block.memories.read_row(0, row).data for row in range(64)]
    reduction = dec.reduce(rows, 128, 64, order)
    return [order.index(column) for column in reduction.deferred], reduction.deferred


def ranked_first(soft, strong, weak, equal):
    """Noisy frame with strong, then weak, positions at the top ranks."""
    soft = [max(-23, min(23, int(value))) for value in soft]
    levels = {p: 30 for p in strong}
    levels.update({p: 30 if equal else 27 for p in weak})
    for p, level in levels.items():
        soft[p] = -level if soft[p] < 0 else level
    return soft


def unit_runs(code):
    """Unit-column sets and the parity columns that they make dependent."""
    supports = {column: parity_support(code, column) for column in range(64, 128)}

    # A parity column is the sum of the unit columns of its support, so
    # ranking that support first defers it. Parity columns are added while
    # the union of supports stays within a limit below k, each time the one
    # that grows the union least, which gives a run of deferrals.
    def grow(start, limit):
        chosen = [start]
        union = set(supports[start])
        while True:
            growth, column = min((len(union | supports[c]), c) for c in supports if c not in chosen)
            if growth > limit:
                return sorted(union), sorted(chosen)
            chosen.append(column)
            union |= supports[column]

    runs = [grow(start, limit) for start, limit in ((64, 62), (81, 56), (104, 44))]

    # Every unit column but one defers each parity column that misses its
    # row, about half of them, before the last pivot is found.
    for row in (0, 31, 63):
        runs.append(([p for p in range(64) if p != row],
                     [c for c in range(64, 128) if row not in supports[c]]))
    return runs


def corner_dependent():
    """Received values that rank dependent columns among the first."""
    case = AcceptCase("corner_ebch128_dependent", "(128,64) with dependent columns ranked first", seed=3200)
    code = ebch128_setup(case)
    noise = iter(random_frames(code, 4.0, 60, 3202))

    # Equal magnitudes rank the unit columns before the parity columns by index
    variants = [("unit columns", strong, weak) for strong, weak in unit_runs(code)]

    # A sum of two parity checks: two parity columns ranked first, then the
    # symmetric difference of their supports, whose last column is deferred.
    for first, second in ((64, 65), (90, 101), (120, 127)):
        spread = sorted(parity_support(code, first) ^ parity_support(code, second))
        variants.append(("two parity columns", [first, second], spread))

    for mag_bits in (5, 3):
        case.sync()
        case.comment(f"magnitude bits {mag_bits}")
        case.set_config(mag_bits, 0xFF)
        for kind, strong, weak in variants:
            for stop in STOPS:
                soft = ranked_first(next(noise), strong, weak, kind == "unit columns")
                ranks, columns = deferred_ranks(case, soft)
                early = [(rank, column) for rank, column in zip(ranks, columns) if rank < 64]
                if kind == "unit columns":
                    expected = list(range(len(strong), len(strong) + len(weak)))
                    assert ranks[: len(weak)] == expected and columns[: len(weak)] == weak
                    note = (f"{kind}: {len(weak)} deferred at ranks {len(strong)} to "
                            f"{len(strong) + len(weak) - 1}")
                    if ranks[len(weak):]:
                        note += ", then ranks " + ", ".join(str(rank) for rank in ranks[len(weak):])
                else:
                    assert early and early[0][0] == len(strong) + len(weak) - 1
                    note = f"{kind}: deferred at ranks " + ", ".join(str(rank) for rank, _ in early)
                case.send(soft, 0, 1024, stop, note=f"{STOP_LABELS[stop]}, {note}")
    case.sync()
    return case


def corner_deferral_rate():
    """Latency and rate on frames whose reduction takes the most columns."""
    case = AcceptCase("corner_ebch128_deferral_rate",
                      "(128,64) latency and rate with long runs of deferred columns", seed=3250)
    case.plusargs = TARGET_ARGS
    code = ebch128_setup(case)
    runs = unit_runs(code)[3:]
    for index, (ebno, soft) in enumerate(sweep_frames(code, 60, 3252)):
        strong, weak = runs[index % len(runs)]
        soft = ranked_first(soft, strong, weak, True)
        ranks, _ = deferred_ranks(case, soft)
        columns = 64 + len(ranks)
        case.send(soft, 0, 1024, dec.STOP_OFF, note=f"reduction over {columns} columns")
    case.sync()
    return case


def corner_budget_one():
    case = AcceptCase("corner_ebch128_budget1", "(128,64) with a budget of one pattern", seed=3300)
    code = ebch128_setup(case)
    for index, (ebno, soft) in enumerate(sweep_frames(code, 30, 3301)):
        case.send(soft, 0, 1, STOPS[index % 3])
    case.comment("quiet frames, certified at pattern 0 where a rule fires")
    for index, (ebno, soft) in enumerate(sweep_frames(code, 10, 3302, low=8, high=12)):
        case.send(soft, 0, 1, STOPS[index % 3])
    case.sync()
    return case


def gmd_frame(code, rng, message, errors):
    """Clean (128,64) codeword at high magnitudes with a few weak errors."""
    word = code.encode(message)
    soft = []
    for p in range(128):
        level = int(rng.integers(26, 31))
        soft.append(-level if (word >> p) & 1 else level)
    for p in rng.choice(128, size=errors, replace=False):
        p = int(p)
        level = int(rng.integers(1, 6))
        soft[p] = level if (word >> p) & 1 else -level
    return soft


def corner_late_stop():
    """Stops that fire in the last groups while the next frame is waiting."""
    case = AcceptCase("corner_ebch128_late_stop",
                      "(128,64) back-to-back frames certified at late patterns", seed=3400)
    case.plusargs = "+src_gap=0 +sink_stall=0"
    case.notes.append("The pattern table is loaded in reverse, so the masks that most often reach")
    case.notes.append("the best codeword come last and certification falls in the last groups.")
    code = ebch128_setup(case, table=patterns.read_table("ebch128")[::-1])
    rng = np.random.default_rng(3401)

    # Frames certified by BGWG at pattern 900 or later. Pattern 1023 holds
    # the zero mask and is by far the most common, so it is capped.
    late = []
    at_last = 0
    for ebno in (3.5, 4.0, 4.5, 5.0):
        for soft in random_frames(code, ebno, 300, int(3410 + 2 * ebno)):
            index = model_decode(case, 0, 1024, dec.STOP_BGWG, soft).certified_index
            if index == 1023 and at_last < 20:
                at_last += 1
                late.append((index, list(soft)))
            elif 900 <= index < 1023:
                late.append((index, list(soft)))
    late = [late[index] for index in rng.permutation(len(late))]
    lanes = [sum(1 for index, _ in late if index % 4 == lane) for lane in range(4)]
    case.notes.append("late certifications by lane: " + ", ".join(str(count) for count in lanes))

    extras = (0, 1, 2, 3, 4, 7, 11, 15, 60)
    case.comment("BGWG, budget ends 0 to 60 patterns after the certifying one")
    for number, (index, soft) in enumerate(late):
        budget = min(1024, index + 1 + extras[number % len(extras)])
        result = case.send(soft, 0, budget, dec.STOP_BGWG,
                           note=f"certified at pattern {index}, budget {budget}")
        assert result.certified_index == index
        if number % 5 == 4:
            filler = late[(number * 7) % len(late)][1]
            case.send(filler, 0, 1024, dec.STOP_OFF, note="stop off behind it")

    case.comment("GMD on strong frames, certified at pattern 1023")
    for number in range(12):
        soft = gmd_frame(code, rng, int(rng.integers(0, 1 << 62)), int(rng.integers(0, 6)))
        result = case.send(soft, 0, 1024, dec.STOP_GMD)
        assert result.certified_index == 1023

    # Golay reads the same reversed entries, masked to its window of 12
    case.sync()
    golay = codes.get("golay24")
    case.load_slot(1, golay, 768)
    case.comment("late stops in slot 0 with Golay frames of slot 1 behind them")
    golay_frames = iter(sweep_frames(golay, 24, 3420))
    for number, (index, soft) in enumerate(late[:24]):
        case.send(soft, 0, min(1024, index + 1 + number % 4), dec.STOP_BGWG)
        ebno, golay_soft = next(golay_frames)
        case.send(golay_soft, 1, (16, 64, 256)[number % 3], STOPS[number % 3])

    case.comment("late stops with a short job or a failed frame behind them")
    for number, (index, soft) in enumerate(late[24:40]):
        case.send(soft, 0, 1024, dec.STOP_BGWG, note=f"certified at pattern {index}")
        follower = late[(number * 5) % len(late)][1]
        kind = number % 4
        if kind == 0:
            case.send(follower, 0, 1, dec.STOP_BGWG, note="budget 1 behind it")
            continue
        word = dec.JobWord(slot=0, budget=1024, stop=dec.STOP_RESERVED if kind == 2 else dec.STOP_BGWG,
                           tag=case.next_tag())
        beats = case.frame_beats(follower, word)
        if kind == 1:
            case.comment("length error behind it, TLAST on beat 3")
            beats[3][1] = 1
            beats = beats[:4]
        elif kind == 2:
            case.comment("configuration error behind it")
        else:
            case.comment("start of frame on beat 9 behind it")
            beats = beats[:9]
        case.queue(beats)
    case.send(late[0][1], 0, 1024, dec.STOP_BGWG, note="closes the last frame")
    case.sync()
    return case


# -----------------------------------------------------------------------------
# Codes interleaved over both slots
# -----------------------------------------------------------------------------
def corner_mixed_codes():
    case = AcceptCase("corner_mixed_codes",
                      "Golay, (15,7,5) and (128,64) interleaved over both slots", seed=3600)
    tables = {name: patterns.read_table(name) for name in ("ebch128", "golay24", "bch15")}
    bases = {"ebch128": 0, "golay24": 512, "bch15": 768}
    sizes = {"ebch128": 512, "golay24": 256, "bch15": 128}
    budgets = {"ebch128": (1, 64, 512), "golay24": (16, 128, 256), "bch15": (4, 32, 128)}
    for name, base in bases.items():
        case.load_patterns(base, tables[name][: sizes[name]])

    groups = (("golay24", "ebch128"), ("bch15", "ebch128"), ("bch15", "golay24"), ("ebch128", "golay24"))
    loaded = [None, None]
    for number, pair in enumerate(groups):
        case.sync()
        for slot, name in enumerate(pair):
            if loaded[slot] != name:
                case.load_slot(slot, codes.get(name), bases[name])
                loaded[slot] = name
        case.comment(f"group {number}: {pair[0]} in slot 0, {pair[1]} in slot 1")
        streams = [sweep_frames(codes.get(name), 24, 3610 + 10 * number + slot)
                   for slot, name in enumerate(pair)]
        quiet = [sweep_frames(codes.get(name), 6, 3650 + 10 * number + slot, low=7, high=12)
                 for slot, name in enumerate(pair)]
        for index in range(30):
            for slot, name in enumerate(pair):
                frames = streams[slot] if index < 24 else quiet[slot]
                soft = frames[index % 24 if index < 24 else index - 24][1]
                stop = STOPS[(index + slot) % 3]
                case.send(soft, slot, budgets[name][(index // 3 + slot) % 3], stop)
    case.sync()
    case.read(blk.RESULTS)
    return case


CASES = {
    **{f"accept_ebch128_mixed_{index}": (lambda index=index: accept_mixed(index, *MIXED_CONFIGS[index]))
       for index in range(len(MIXED_CONFIGS))},
    **{f"accept_ebch128_full_{index}": (lambda index=index: accept_full(index)) for index in range(2)},
    "accept_ebch128_apb": accept_apb,
    "corner_ebch128_magnitudes": corner_magnitudes,
    "corner_ebch128_dependent": corner_dependent,
    "corner_ebch128_deferral_rate": corner_deferral_rate,
    "corner_ebch128_budget1": corner_budget_one,
    "corner_ebch128_late_stop": corner_late_stop,
    "corner_mixed_codes": corner_mixed_codes,
}


def main():
    parser = argparse.ArgumentParser(description="Write the (128,64) acceptance and corner cases.")
    parser.add_argument("cases", nargs="*", default=list(CASES))
    parser.add_argument("--out", default=str(CASE_DIR))
    args = parser.parse_args()
    for name in args.cases:
        case = CASES[name]()
        folder = case.save(args.out)
        print(f"{folder}: {len(case.block.results)} results")


if __name__ == "__main__":
    main()
