#!/usr/bin/env python3
# =============================================================================
# cases.py : ORBGRAND top-level test cases from the reference model
# =============================================================================

import argparse
import collections
import copy
import functools
import itertools
import sys
from pathlib import Path

import numpy as np

if __package__ in (None, ""):
    sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
    __package__ = "model.grand"

from .. import channel  # noqa: E402
from . import block as blk  # noqa: E402
from . import code_set, reference  # noqa: E402
from ..sweep_lines import SweepLines  # noqa: E402

CASE_DIR = Path(__file__).resolve().parents[2] / "tests" / "cases" / "grand"
GENERATOR = "dv/model/grand/cases.py"
MASK32 = blk.MASK32
BACKPRESSURE = ("+src_gap=25", "+sink_stall=25")
LATENCY_BASE = 200
APB_COMMANDS = ("W", "WE", "WS", "R", "R2", "RE")
PROT_VALUES = tuple(range(1, 8))


# -----------------------------------------------------------------------------
# Case writer
# -----------------------------------------------------------------------------
class Case(SweepLines):
    def __init__(self, name, summary, seed, junk=False):
        self.name = name
        self.summary = summary
        self.block = blk.Block()
        self.rng = np.random.default_rng(seed)
        self.junk = junk
        self.lines = []
        self.plusargs = []
        self.notes = []
        self.either = set()
        self.tag = 0
        self.prot_values = ()

    # APB
    def comment(self, text):
        self.lines.append(f"# {text}")

    def write(self, addr, data, strb=0xF):
        error = self.block.write(addr, data, strb)
        if strb == 0xF:
            self.lines.append(f"{'WE' if error else 'W'} {addr:03x} {data:08x}")
        elif error:
            raise ValueError(f"strobed write to {addr:03x} would get PSLVERR")
        else:
            self.lines.append(f"WS {addr:03x} {data:08x} {strb:x}")
        return error

    def write_error(self, addr, data):
        if not self.write(addr, data):
            raise ValueError(f"write to {addr:03x} was expected to fail")

    def read(self, addr, mask=MASK32):
        data, error = self.block.read(addr)
        if error:
            self.lines.append(f"RE {addr:03x}")
        else:
            self.lines.append(f"R {addr:03x} {data & mask:08x} {mask:08x}")
        return data

    def read_either(self, addr, first, second, mask=MASK32):
        self.lines.append(f"R2 {addr:03x} {first & mask:08x} {second & mask:08x} {mask:08x}")

    def expect_register(self, addr, value, mask=MASK32):
        """A register at a point the timing fixes but the model cannot see."""
        self.lines.append(f"R {addr:03x} {value & mask:08x} {mask:08x}")

    def irq(self):
        self.lines.append(f"IRQ {self.block.irq}")

    # testbench
    def sync(self):
        self.lines.append("S")

    def sent(self):
        self.lines.append("Q")

    def wait(self, cycles):
        self.lines.append(f"C {cycles:x}")

    def sink_hold(self, beats=0):
        self.lines.append(f"SINK 0 {beats:x}")

    def sink_release(self):
        self.lines.append("SINK 1")

    def flip(self, row, bit):
        self.block.memory.flip(row, bit)
        self.lines.append(f"FLIP {row:x} {bit:x}")

    def flip_column(self, slot, position, bit):
        self.flip(*blk.flip_position(slot, position, bit))

    def lose_open_frame(self):
        """A frame cut by reset still has its line, which the testbench skips."""
        if self.block.frame is not None:
            word = self.block.frame["job"].word
            self.block.results.append(blk.error_result(word, blk.CAUSE_LENGTH))
            self.block.frame = None

    def reset(self, cycles, access=False):
        self.lose_open_frame()
        self.block.reset()
        self.lines.append(f"{'RSTA' if access else 'RST'} {cycles:x}")

    def reset_in_write(self, delay, cycles):
        self.lose_open_frame()
        self.block.reset()
        self.lines.append(f"RSTW {delay:x} {cycles:x}")

    def abort(self, committed, end=None):
        """Abort now; results from index committed up to end come back aborted."""
        self.lines.append(f"W {blk.CONTROL:03x} 00000001")
        self.block.abort(committed, end)

    def may_abort(self, first):
        self.either.update(range(first, len(self.block.results)))

    def abort_pair(self, spacing, first_beat, beats):
        """CONTROL.ABORT with nothing in flight, the frame's first beat taken
        first_beat cycles after its access cycle and a second CONTROL.ABORT
        spacing cycles after it. The rest of the frame arrives after the
        second abort has taken effect, so it is discarded."""
        self.block.write(blk.CONTROL, 1)
        self.abort_pair_lines(spacing, first_beat, beats)
        self.block.beat(*beats[0])
        self.block.abort(len(self.block.results))
        for beat in beats[1:]:
            self.block.beat(*beat)

    # memory and slots
    def memory_write(self, slot, position, data):
        self.write(blk.MEM_ADDR, position | (slot << 16))
        self.write(blk.MEM_DATA, data)
        self.write(blk.MEM_CMD, blk.CMD_WRITE)

    def memory_read(self, slot, position, check_data=True):
        self.write(blk.MEM_ADDR, position | (slot << 16))
        self.write(blk.MEM_CMD, blk.CMD_READ)
        if check_data:
            self.read(blk.MEM_DATA)
        self.read(blk.MEM_STATUS)

    def load_slot(self, slot, code, enable=True, columns=None, r=None):
        self.comment(f"slot {slot}: {code.name} ({code.n},{code.k})")
        if self.block.slots[slot].enable:
            self.write(blk.SLOT_CTRL[slot], 0)
        self.write(blk.SLOT_GEOM[slot], blk.geom_word(code.n, code.r if r is None else r))
        for position, column in enumerate(code.columns if columns is None else columns):
            self.memory_write(slot, position, column)
        if enable:
            self.write(blk.SLOT_CTRL[slot], 1)

    def set_sat_limit(self, limit):
        self.write(blk.CONFIG, limit << 8)

    # stream
    def next_tag(self):
        tag = self.tag
        self.tag = (self.tag + 1) & 0xFF
        return tag

    def lane_byte(self, value):
        byte = value & 0x3F
        if self.junk:
            byte |= int(self.rng.integers(0, 4)) << 6
        elif value < 0:
            byte |= 0xC0
        return byte

    def frame_beats(self, soft, slot, lim, beats=None, tag=None):
        word = blk.JobWord(slot=slot, lim=lim, tag=self.next_tag() if tag is None else tag)
        count = blk.beats_of(len(soft)) if beats is None else beats
        result = []
        for beat in range(count):
            tdata = 0
            for lane in range(8):
                position = 8 * beat + lane
                if position < len(soft):
                    byte = self.lane_byte(int(soft[position]))
                elif self.junk:
                    byte = int(self.rng.integers(0, 256))
                else:
                    byte = 0
                tdata |= byte << (8 * lane)
            if beat == 0:
                tuser = word.tuser()
            elif self.junk:
                tuser = int(self.rng.integers(0, 1 << 16)) << 1
            else:
                tuser = 0
            result.append([tdata, int(beat == count - 1), tuser])
        return result

    def frame_lines(self, beats):
        self.lines.append(f"F {len(beats):x}")
        for tdata, tlast, tuser in beats:
            self.lines.append(f"B {tdata:016x} {tlast:x} {tuser:05x}")

    def queue(self, beats):
        self.frame_lines(beats)
        for beat in beats:
            self.block.beat(*beat)

    def send(self, soft, slot, lim, note=None):
        before = len(self.block.results)
        if note:
            self.comment(note)
        self.queue(self.frame_beats(soft, slot, lim))
        return self.block.results[before] if len(self.block.results) > before else None

    # output
    def drive_prot(self, values=PROT_VALUES):
        """Give every APB transfer of the case the next PPROT value in turn.
        The model has no PPROT, so each response stays that of PPROT = 0."""
        self.prot_values = tuple(values)
        self.notes.append(f"PPROT takes the values {', '.join(map(str, self.prot_values))} in turn, "
                          f"one APB transfer each, with the responses expected for PPROT = 0")

    def stim_lines(self):
        if not self.prot_values:
            return self.lines
        values = itertools.cycle(self.prot_values)
        lines = []
        for line in self.lines:
            keyword = line.split()[0]
            if keyword == "RSTA":
                raise ValueError("RSTA must be followed by its frame and access, without PROT")
            if keyword in APB_COMMANDS:
                lines.append(f"PROT {next(values):x}")
            lines.append(line)
        return lines

    def save(self, directory=CASE_DIR):
        folder = Path(directory) / self.name
        folder.mkdir(parents=True, exist_ok=True)
        header = [f"# {self.name} : {self.summary}", f"# Generated by {GENERATOR}, do not edit."]
        header += [f"# {note}" for note in self.notes]
        (folder / "stim.txt").write_text("\n".join(header + self.stim_lines()) + "\n")
        expect = [result.expect_line(index in self.either) for index, result in enumerate(self.block.results)]
        (folder / "expect.txt").write_text("\n".join(header + expect) + "\n")
        plusargs = folder / "plusargs.txt"
        if self.plusargs:
            plusargs.write_text("\n".join(header + self.plusargs) + "\n")
        elif plusargs.exists():
            plusargs.unlink()
        return folder

    def summary_line(self):
        results = self.block.results
        decoded = [result for result in results if not result.is_error]
        heads = [result.heads for result in decoded]
        outcomes = collections.Counter(result.outcome for result in results)
        text = f"{self.name}: {len(results)} results"
        text += f" ({outcomes[0]} decoded, {outcomes[1]} abandoned, {outcomes[2]} saturated, {outcomes[3]} error)"
        if heads:
            text += f", H mean {np.mean(heads):.1f} max {max(heads)} sum {sum(heads)}"
        return text


# -----------------------------------------------------------------------------
# Frames
# -----------------------------------------------------------------------------
def channel_frames(code, ebno_db, count, seed):
    """Soft frames of random codewords and the codewords themselves."""
    link = channel.Channel(code.n, code.k, ebno_db, seed)
    codewords = code.random_codewords(count, np.random.default_rng(seed + 7))
    return link.transmit(codewords), codewords


def sweep(code, points, count, seed):
    """count frames spread evenly over the Eb/No points."""
    frames = []
    per_point = -(-count // len(points))
    for index, ebno in enumerate(points):
        soft, _ = channel_frames(code, float(ebno), per_point, seed + 1000 * index)
        frames.extend(soft)
    return frames[:count]


def ranked_frame(code, rng, mag, error_ranks, codeword=True):
    """Soft frame with magnitudes mag and hard-decision errors at the given
    ranks of that ordering."""
    order = reference.rank_order(mag)
    errors = np.zeros(code.n, dtype=np.uint8)
    for rank in error_ranks:
        errors[order[rank - 1]] = 1
    word = code.random_codewords(1, rng)[0] if codeword else np.zeros(code.n, dtype=np.uint8)
    return blk.codeword_soft(word, errors, mag)


def distinct_mag(code, rng, low=1):
    return rng.integers(low, 31, size=code.n)


def job_result(case, slot, soft, lim):
    """Model result of a frame on a slot, without sending it."""
    state = case.block.slots[slot]
    job = blk.Job(word=blk.JobWord(slot, lim, 0), n=state.n, r=state.r, sat_limit=case.block.sat_limit,
                  soft=list(soft))
    return blk.decode_job(job, case.block.memory)[0]


def expect_guess(result, lw=None, ranks=None, found=True):
    """Stop the generator when a constructed frame misses its purpose."""
    guess = result.decoding.guess
    wrong = guess.found != found
    wrong |= lw is not None and guess.lw != lw
    wrong |= ranks is not None and sorted(guess.ranks) != sorted(ranks)
    if wrong:
        raise RuntimeError(f"frame decodes to {guess}, not the intended guess")
    return result


def designed_code(n, r, seed, dependent_ranks_sets, mag):
    """Random H of r rows where the columns of each rank set XOR to zero."""
    rng = np.random.default_rng(seed)
    order = reference.rank_order(mag)
    columns = [int(value) for value in rng.integers(0, 1 << r, size=n, dtype=np.uint64)]
    for ranks in dependent_ranks_sets:
        positions = [int(order[rank - 1]) for rank in ranks]
        value = 0
        for position in positions[:-1]:
            value ^= columns[position]
        columns[positions[-1]] = value
    check = np.array([[(column >> bit) & 1 for column in columns] for bit in range(r)], dtype=np.uint8)
    return code_set.from_check(f"designed{n}_{r}", check)


# -----------------------------------------------------------------------------
# Acceptance
# -----------------------------------------------------------------------------
ACCEPTANCE = [
    # name, slot codes, Eb/No points, LIM per code, frames
    ("acceptance_short", ("hamming16", "golay24"), ((1, 2, 3, 4, 5), (1, 2, 3, 4, 5)), (40, 64), 700),
    ("acceptance_golay24", ("golay24", "hamming16"), ((1, 2, 3, 4, 5), (1, 3, 5)), (64, 127), 500),
    ("acceptance_bch127", ("bch127", "golay24"), ((4, 5, 6, 7), (2, 3, 4)), (64, 48), 500),
    ("acceptance_ebch256", ("ebch256", "bch127"), ((4.5, 5, 6, 7), (5, 6, 7)), (64, 64), 450),
    ("acceptance_random256", ("random256", "ebch256"), ((5, 5.5, 6, 7), (5, 6, 7)), (64, 48), 450),
    ("acceptance_mixed256", ("random256", "ebch256"), ((5.5, 6, 7), (5, 6, 7)), (48, 64), 400),
]


def acceptance(name, names, points, lims, count, seed):
    codes = [code_set.get(code_name) for code_name in names]
    case = Case(name, f"{names[0]} and {names[1]} interleaved, Eb/No {points[0]} and {points[1]} dB",
                seed=seed)
    case.plusargs = list(BACKPRESSURE) + [f"+max_latency_base={LATENCY_BASE}"]
    for slot, code in enumerate(codes):
        case.load_slot(slot, code)

    # two thirds of the frames on slot 0, in random order
    counts = (count - count // 3, count // 3)
    frames = [sweep(code, points[slot], counts[slot], seed + 17 * slot) for slot, code in enumerate(codes)]
    slots = np.array([0] * counts[0] + [1] * counts[1])
    case.rng.shuffle(slots)
    position = [0, 0]
    for slot in slots:
        soft = frames[slot][position[slot]]
        position[slot] += 1
        case.send(soft, int(slot), lims[slot])
    case.sync()
    for addr in (blk.JOBS_ADMITTED, blk.RESULTS, blk.ERRORS, blk.BEATS_DISCARDED, blk.ECC_CORRECTED):
        case.read(addr)
    return case


def rate():
    code = code_set.random256()
    case = Case("rate_random256", "n = 256 frames of H at most 32, stream always ready", seed=301)
    case.plusargs = ["+src_gap=0", "+sink_stall=0", "+max_interval=100", f"+max_latency_base={LATENCY_BASE}"]
    case.load_slot(0, code)
    kept = 0
    for soft in sweep(code, (5.5, 6, 6.5, 7), 400, 301):
        result = job_result(case, 0, soft, 64)
        if result.heads <= 32:
            case.send(soft, 0, 64)
            kept += 1
        if kept == 200:
            break
    case.notes.append(f"{kept} frames kept by the model for H at most 32")
    case.sync()
    case.read(blk.RESULTS)
    return case


def worst():
    code = code_set.random256()
    case = Case("worst_random256", "abandoned n = 256 job at LIM 64, then a short job behind it", seed=311)
    case.plusargs = [f"+max_latency_base={LATENCY_BASE}", "+watchdog=20000"]
    case.load_slot(0, code)
    rng = case.rng
    mag = distinct_mag(code, rng)
    for round_index in range(2):
        # errors among the most reliable positions, beyond any guess of LW 64
        soft = ranked_frame(code, rng, mag, [200, 220, 240, 256])
        result = expect_guess(job_result(case, 0, soft, 64), found=False)
        if result.heads != 3126:
            raise RuntimeError(f"abandoned job gives H = {result.heads}")
        case.send(soft, 0, 64, note="abandoned after 3,126 heads")
        soft = ranked_frame(code, rng, mag, [])
        case.send(soft, 0, 64, note="codeword frame admitted behind it")
        case.sync()
    case.read(blk.RESULTS)
    return case


# -----------------------------------------------------------------------------
# Decoding rules
# -----------------------------------------------------------------------------
def directed_guesses():
    case = Case("directed_guesses", "LW 0, rank 1, LW = LIM, LIM + 1, LIM 0 and LIM 1 on a random r = 32 code",
                seed=401)
    code = code_set.random_code(64, 32, 401)
    case.load_slot(0, code)
    rng = case.rng

    def frame(errors, lim, note, **intended):
        mag = distinct_mag(code, rng)
        soft = ranked_frame(code, rng, mag, errors)
        expect_guess(job_result(case, 0, soft, lim), **intended)
        case.send(soft, 0, lim, note=note)

    frame([], 40, "codeword frame", lw=0)
    frame([1], 40, "one flip at rank 1", lw=1, ranks=[1])
    frame([2], 40, "one flip at rank 2", lw=2, ranks=[2])
    frame([9], 40, "head (9), empty tail", lw=9, ranks=[9])
    frame([8, 7, 6, 5, 4, 3, 2, 1], 40, "full tail, LW 36", lw=36)
    frame([30, 10], 40, "match at LW = LIM", lw=40, ranks=[30, 10])
    frame([30, 11], 40, "match at LIM + 1: abandoned", found=False)
    frame([41], 40, "single flip at rank LIM + 1: abandoned", found=False)
    frame([], 0, "LIM 0, codeword frame", lw=0)
    frame([1], 0, "LIM 0, flip at rank 1: abandoned", found=False)
    frame([1], 1, "LIM 1, flip at rank 1", lw=1)
    frame([2], 1, "LIM 1, flip at rank 2: abandoned", found=False)
    frame([64], 127, "flip at rank n = 64, LIM 127", lw=64)
    frame([17, 16, 15, 14, 13], 127, "five-part head", lw=75)
    for lim in (5, 12, 20, 33):
        for _ in range(4):
            ranks = sorted(set(int(x) for x in rng.integers(1, 14, size=int(rng.integers(1, 4)))))
            mag = distinct_mag(code, rng)
            soft = ranked_frame(code, rng, mag, ranks)
            case.send(soft, 0, lim, note=f"random ranks {ranks}, LIM {lim}")
    case.sync()
    return case


def directed_ties():
    case = Case("directed_ties", "equal-LW guesses decided by head weight, head order and tail index", seed=411)
    rng = case.rng
    ties = [
        ("tail index: (2 3) before (1 4)", [[1, 2, 3, 4]], [1, 4], [2, 3]),
        ("tail index: (1 2 5) before (8)", [[1, 2, 5, 8]], [8], [1, 2, 5]),
        ("head order: (10 9) before (19)", [[9, 10, 19]], [19], [10, 9]),
        ("head weight: (12) + 1 before (13)", [[1, 12, 13]], [13], [12, 1]),
        ("head order: (12 9) + 1 before (13 9)", [[1, 12, 13]], [13, 9], [12, 9, 1]),
        ("head order: (11 10) before (12 9) at LW 21", [[9, 10, 11, 12]], [12, 9], [11, 10]),
    ]
    for index, (note, dependent, sent_ranks, decoded_ranks) in enumerate(ties):
        slot = index % 2
        mag = rng.permutation(np.repeat(np.arange(1, 21), 2))
        code = designed_code(40, 32, 411 + index, dependent, mag)
        case.sync()
        case.load_slot(slot, code)
        soft = ranked_frame(code, rng, mag, sent_ranks)
        result = job_result(case, slot, soft, 64)
        expect_guess(result, ranks=decoded_ranks)
        case.send(soft, slot, 64, note=f"{note}, decoded as {list(result.decoding.guess.ranks)}")
    case.sync()
    return case


def directed_nine_parts():
    code = code_set.pair17()
    case = Case("directed_nine_parts", "heads of nine parts on a (17,1) code", seed=421)
    case.load_slot(1, code)
    rng = case.rng

    # positions 0 to 7 least reliable, so the nonzero word covers ranks 1 to 8
    mag = np.concatenate([np.arange(1, 9), np.arange(12, 21)])
    head = list(range(9, 18))
    for ranks, lim, intended in (
        (head, 127, dict(lw=117, ranks=head)),
        (head + [3], 127, dict(lw=120, ranks=head + [3])),
        (head + [3], 120, dict(lw=120)),
        (head + [3], 119, dict(found=False)),
        (head + [1, 2], 127, dict(lw=120, ranks=head + [1, 2])),
        (head[:-1], 127, dict(lw=100)),
    ):
        soft = ranked_frame(code, rng, mag, ranks)
        expect_guess(job_result(case, 1, soft, lim), **intended)
        case.send(soft, 1, lim, note=f"ranks {ranks}, LIM {lim}")
    case.sync()
    return case


def directed_magnitudes():
    case = Case("directed_magnitudes", "all magnitudes equal, zero magnitudes and saturated symbols", seed=431)
    golay = code_set.golay24()
    wide = code_set.random256()
    case.load_slot(0, golay)
    case.load_slot(1, wide)
    rng = case.rng
    for slot, code in ((0, golay), (1, wide)):
        for level in (0, 1, 17, 31):
            mag = np.full(code.n, level)
            for ranks in ([], [1], [2, 5], [code.n // 2], [code.n]):
                soft = ranked_frame(code, rng, mag, ranks)
                case.send(soft, slot, 64, note=f"{code.name}, every magnitude {level}, errors at ranks {ranks}")

        # A symbol of magnitude 0 carries hard decision 0, so a sent one
        # there is an error that the ranking places first.
        for zeros in (1, 3, 8, 20):
            mag = distinct_mag(code, rng)
            positions = rng.choice(code.n, size=zeros, replace=False)
            mag[positions] = 0
            word = code.random_codewords(1, rng)[0]
            soft = blk.codeword_soft(word, np.zeros(code.n, dtype=np.uint8), mag)
            case.send(soft, slot, 64, note=f"{code.name}, {zeros} zero magnitudes")
        for _ in range(3):
            mag = rng.choice([0, 31], size=code.n)
            errors = (rng.random(code.n) < 0.05).astype(np.uint8)
            soft = blk.codeword_soft(code.random_codewords(1, rng)[0], errors, mag)
            case.send(soft, slot, 64, note=f"{code.name}, magnitudes 0 and 31 only")
    case.sync()
    return case


def directed_codes():
    case = Case("directed_codes", "n = 16, 127 and 256, r = 1 and r = 32, back-to-back codes on both slots",
                seed=441)
    case.plusargs = [f"+max_latency_base={LATENCY_BASE}"]
    rng = case.rng
    pairs = [
        (code_set.hamming16(), code_set.random256()),
        (code_set.parity16(), code_set.bch127()),
        (code_set.ebch256(), code_set.random_code(250, 32, 442)),
        (code_set.random_code(17, 16, 443), code_set.golay24()),
    ]
    for first, second in pairs:
        case.sync()
        case.load_slot(0, first)
        case.load_slot(1, second)
        frames = [sweep(code, (4, 6), 10, int(rng.integers(1, 1000))) for code in (first, second)]
        for index in range(10):
            for slot in (0, 1):
                case.send(frames[slot][index], slot, 48)
    case.sync()
    case.read(blk.RESULTS)
    return case


def directed_saturated():
    code = code_set.random256()
    case = Case("directed_saturated", "saturated counts up to 256 and the SAT_LIMIT outcome", seed=451)
    case.load_slot(0, code)
    rng = case.rng

    def frame(saturated, errors=()):
        mag = distinct_mag(code, rng)
        mag[rng.choice(code.n, size=saturated, replace=False)] = 31
        return ranked_frame(code, rng, mag, errors)

    all_saturated = ranked_frame(code, rng, np.full(256, 31), [])
    all_abandoned = ranked_frame(code, rng, np.full(256, 31), [250, 251, 252, 253])
    case.comment("default SAT_LIMIT of 511")
    case.read(blk.CONFIG)
    case.send(all_saturated, 0, 64, note="every symbol saturated, SATURATED = 256")
    case.send(all_abandoned, 0, 64, note="every symbol saturated and abandoned")
    for limit, counts in ((255, (255, 256)), (0, (0, 1)), (100, (100, 101, 7))):
        case.sync()
        case.set_sat_limit(limit)
        case.read(blk.CONFIG)
        for count in counts:
            case.send(frame(count, [1, 3]), 0, 64, note=f"SAT_LIMIT {limit}, {count} saturated")
        case.send(all_saturated, 0, 64)
        case.send(all_abandoned, 0, 64)
    case.sync()
    case.write(blk.CONFIG, 0xFFFFFFFF)
    case.read(blk.CONFIG)
    return case


# -----------------------------------------------------------------------------
# Stream errors and flow control
# -----------------------------------------------------------------------------
def directed_frame_errors():
    case = Case("directed_frame_errors", "frame length and configuration errors between good frames", seed=461)
    golay = code_set.golay24()
    case.load_slot(0, golay)
    rng = case.rng
    frames = iter(sweep(golay, (4,), 60, 461))

    def good():
        case.send(next(frames), 0, 64)

    def counters():
        case.sync()
        for addr in (blk.JOBS_ADMITTED, blk.RESULTS, blk.ERRORS, blk.BEATS_DISCARDED):
            case.read(addr)
        case.read(blk.IRQ_STATUS)

    good()
    case.comment("beats outside a frame")
    case.queue([[0x1111, 0, 0], [0x2222, 1, 0], [0x3333, 0, 0x1FFFE]])
    good()
    case.comment("TLAST early, on beat 1 of 3")
    beats = case.frame_beats(next(frames), 0, 64)
    beats[1][1] = 1
    case.queue(beats[:2])
    good()
    case.comment("TLAST on the first beat")
    beats = case.frame_beats(next(frames), 0, 64)
    beats[0][1] = 1
    case.queue(beats[:1])
    good()
    case.comment("no TLAST on the last beat: discarded through the next TLAST")
    beats = case.frame_beats(next(frames), 0, 64)
    beats[2][1] = 0
    case.queue(beats + [[0x4444, 0, 0], [0x5555, 1, 0]])
    good()
    case.comment("start of frame on beat 1: the beat starts a new frame")
    beats = case.frame_beats(next(frames), 0, 64)
    case.queue(beats[:1] + case.frame_beats(next(frames), 0, 64))
    good()
    case.comment("start of frame on the last beat")
    beats = case.frame_beats(next(frames), 0, 64)
    case.queue(beats[:2] + case.frame_beats(next(frames), 0, 64))
    counters()

    case.comment("slot 1 disabled: configuration error, beats discarded through TLAST")
    case.send(next(frames), 1, 64)
    good()
    case.comment("a configuration-error frame is not length checked")
    beats = case.frame_beats(next(frames), 1, 64, beats=5)
    case.queue(beats)
    good()
    beats = case.frame_beats(next(frames), 1, 64, beats=1)
    beats[0][1] = 1
    case.queue(beats)
    good()
    case.comment("start of frame while a configuration-error frame is discarded")
    beats = case.frame_beats(next(frames), 1, 64)
    case.queue(beats[:2] + case.frame_beats(next(frames), 0, 64))
    counters()

    for n, r, note in ((15, 4, "n < 16"), (257, 8, "n > 256"), (16, 0, "r = 0"), (64, 33, "r > 32"),
                       (16, 16, "r = n"), (20, 32, "r > n"), (0, 0, "all zero")):
        case.sync()
        case.write(blk.SLOT_CTRL[1], 0)
        case.write(blk.SLOT_GEOM[1], blk.geom_word(n & 0x1FF, r))
        case.read(blk.SLOT_GEOM[1])
        case.write(blk.SLOT_CTRL[1], 1)
        case.comment(f"slot 1 with {note}: configuration error")
        soft = rng.integers(-32, 32, size=max(n & 0x1FF, 16))
        case.send(soft[:24], 1, 64)
        good()
    case.comment("limits that are valid: n = 16, r = 15 and n = 256, r = 1")
    for n, r in ((16, 15), (256, 1), (33, 32)):
        case.sync()
        case.write(blk.SLOT_CTRL[1], 0)
        code = code_set.random_code(n, r, 462 + n)
        case.load_slot(1, code)
        for soft in sweep(code, (5,), 3, 463):
            case.send(soft, 1, 64)
    counters()
    return case


def directed_fifo_full():
    case = Case("directed_fifo_full", "result FIFO full behind a stalled stream", seed=471)
    case.plusargs = ["+src_gap=10"]
    # Every result here has five beats, so the FIFO holds exactly two
    narrow = code_set.ebch256()
    wide = code_set.random256()
    case.load_slot(0, narrow)
    case.load_slot(1, wide)
    frames = [iter(sweep(narrow, (6,), 40, 471)), iter(sweep(wide, (6,), 40, 472))]
    for stall in (0, 3, 7):
        case.comment(f"stream stalled after {stall} beats")
        case.sink_hold(stall)
        for index in range(6):
            case.send(next(frames[index % 2]), index % 2, 48)
        case.wait(4000)
        case.comment("two results in the FIFO, two jobs waiting, the fifth first beat held")
        case.expect_register(blk.STATUS, 0x2, 0x1F)
        case.sink_release()
        case.sync()
        case.read(blk.STATUS)
    return case


def directed_lane_junk():
    case = Case("directed_lane_junk", "lane bits 7:6, lanes past n - 1 and TUSER of later beats ignored",
                seed=481, junk=True)
    case.notes.append("Relies on the decoder's lane rules: lane bits [7:6] and tuser[16:1] after beat 0 ignored.")
    code = code_set.bch127()
    short = code_set.random_code(20, 12, 482)
    case.load_slot(0, code)
    case.load_slot(1, short)
    for soft in sweep(code, (5, 6), 20, 481):
        case.send(soft, 0, 64)
    for soft in sweep(short, (3, 5), 20, 483):
        case.send(soft, 1, 64)
    case.sync()
    case.read(blk.ERRORS)
    return case


# -----------------------------------------------------------------------------
# Column memory faults
# -----------------------------------------------------------------------------
def ecc_registers(case):
    for addr in (blk.ECC_LOG, blk.ECC_CORRECTED, blk.ECC_UNCORRECTABLE, blk.IRQ_STATUS):
        case.read(addr)
    case.irq()


def clear_ecc(case):
    case.write(blk.ECC_LOG, 1 << 31)
    case.write(blk.ECC_CORRECTED, 0)
    case.write(blk.ECC_UNCORRECTABLE, 0)
    case.write(blk.IRQ_STATUS, blk.IRQ_MASK)
    case.irq()


def directed_ecc_single():
    case = Case("directed_ecc_single", "single-bit column errors corrected and logged", seed=491)
    golay = code_set.golay24()
    wide = code_set.random256()
    case.load_slot(0, golay)
    case.load_slot(1, wide)
    case.write(blk.IRQ_ENABLE, blk.IRQ_ECC_CORRECTED | blk.IRQ_ECC_UNCORRECTABLE)
    frames = [iter(sweep(golay, (4,), 60, 491)), iter(sweep(wide, (6,), 60, 492))]

    def jobs(slot, count=2):
        for _ in range(count):
            case.send(next(frames[slot]), slot, 64)
        case.sync()
        ecc_registers(case)

    jobs(0)
    for slot, position, bit, note in (
        (0, 0, 0, "data bit 0 of column 0"),
        (0, 5, 31, "data bit 31 of column 5"),
        (0, 13, 32, "check bit 0 of column 13"),
        (0, 23, 37, "check bit 5 of column 23"),
        (0, 16, 38, "overall parity of column 16"),
        (1, 255, 7, "data bit 7 of column 255"),
        (1, 128, 35, "check bit 3 of column 128"),
        (1, 40, 20, "data bit 20 of column 40"),
    ):
        case.comment(f"slot {slot}: {note}")
        case.flip_column(slot, position, bit)
        jobs(slot)
        case.comment("an APB read corrects without logging")
        case.memory_read(slot, position)
        ecc_registers(case)
        case.flip_column(slot, position, bit)
        clear_ecc(case)

    case.comment("two corrected columns in one row: the higher position is logged")
    case.flip_column(1, 66, 3)
    case.flip_column(1, 69, 33)
    jobs(1, 1)
    case.comment("and in two rows")
    case.flip_column(1, 80, 9)
    jobs(1, 1)
    for position, bit in ((66, 3), (69, 33), (80, 9)):
        case.flip_column(1, position, bit)
    clear_ecc(case)

    case.comment("a frame with a length error still gathers and logs")
    case.flip_column(0, 7, 12)
    beats = case.frame_beats(next(frames[0]), 0, 64)
    beats[0][1] = 1
    case.queue(beats[:1])
    case.sync()
    ecc_registers(case)
    case.comment("a configuration-error frame does not gather")
    case.write(blk.SLOT_CTRL[0], 0)
    case.send(next(frames[0]), 0, 64)
    case.sync()
    ecc_registers(case)
    case.flip_column(0, 7, 12)
    case.write(blk.SLOT_CTRL[0], 1)
    case.comment("a flip in an unused column of a slot, position 30 of golay24")
    case.flip_column(0, 30, 4)
    jobs(0)
    return case


def directed_ecc_double():
    case = Case("directed_ecc_double", "double-bit column error, other slot, repair and retry", seed=501)
    golay = code_set.golay24()
    wide = code_set.ebch256()
    case.load_slot(0, golay)
    case.load_slot(1, wide)
    case.write(blk.IRQ_ENABLE, blk.IRQ_ECC_UNCORRECTABLE | blk.IRQ_JOB_ERROR)
    frames = [iter(sweep(golay, (4,), 40, 501)), iter(sweep(wide, (6,), 40, 502))]
    for slot, position, bits in ((0, 9, (2, 30)), (1, 201, (0, 38)), (1, 7, (33, 36)), (0, 23, (31, 32))):
        code = (golay, wide)[slot]
        case.comment(f"slot {slot} column {position}: bits {bits[0]} and {bits[1]}")
        for bit in bits:
            case.flip_column(slot, position, bit)
        case.send(next(frames[slot]), slot, 64)
        case.send(next(frames[slot]), slot, 64)
        case.comment("the other slot decodes")
        case.send(next(frames[1 - slot]), 1 - slot, 64)
        case.sync()
        ecc_registers(case)
        case.memory_read(slot, position, check_data=False)
        case.comment("repair: disable, rewrite the column, enable")
        case.read(blk.ECC_LOG)
        case.write(blk.SLOT_CTRL[slot], 0)
        case.read(blk.STATUS, 1 << (3 + slot))
        case.memory_write(slot, position, code.columns[position])
        case.write(blk.SLOT_CTRL[slot], 1)
        case.send(next(frames[slot]), slot, 64)
        case.sync()
        ecc_registers(case)
        clear_ecc(case)
    case.read(blk.ERRORS)
    return case


def directed_ecc_rmw():
    case = Case("directed_ecc_rmw", "a column write keeps the errors of its row neighbours", seed=511)
    code = code_set.bch127()
    case.load_slot(0, code)
    frames = iter(sweep(code, (6,), 20, 511))
    case.comment("column 3: two bits, column 6: one bit, same row")
    case.flip_column(0, 3, 4)
    case.flip_column(0, 3, 17)
    case.flip_column(0, 6, 36)
    case.send(next(frames), 0, 64)
    case.sync()
    ecc_registers(case)
    case.comment("write column 5 of the same row")
    case.write(blk.SLOT_CTRL[0], 0)
    case.memory_write(0, 5, code.columns[5] ^ 0x1)
    case.memory_read(0, 5)
    case.write(blk.SLOT_CTRL[0], 1)
    case.send(next(frames), 0, 64)
    case.sync()
    ecc_registers(case)
    case.comment("restore column 5: the job still fails at column 3")
    case.write(blk.SLOT_CTRL[0], 0)
    case.memory_write(0, 5, code.columns[5])
    case.memory_read(0, 6)
    case.write(blk.SLOT_CTRL[0], 1)
    case.send(next(frames), 0, 64)
    case.sync()
    ecc_registers(case)
    case.comment("repair column 3, column 6 is still corrected")
    case.write(blk.SLOT_CTRL[0], 0)
    case.memory_write(0, 3, code.columns[3])
    case.write(blk.SLOT_CTRL[0], 1)
    case.send(next(frames), 0, 64)
    case.sync()
    ecc_registers(case)
    return case


def directed_ecc_log():
    case = Case("directed_ecc_log", "uncorrectable column kept in ECC_LOG over later corrected ones, and repair",
                seed=601)
    golay = code_set.golay24()
    wide = code_set.random256()
    codes = (golay, wide)
    case.load_slot(0, golay)
    case.load_slot(1, wide)
    case.write(blk.IRQ_ENABLE, blk.IRQ_ECC_CORRECTED | blk.IRQ_ECC_UNCORRECTABLE | blk.IRQ_JOB_ERROR)
    frames = [iter(sweep(golay, (4,), 40, 601)), iter(sweep(wide, (6,), 40, 602))]

    def job(slot):
        case.send(next(frames[slot]), slot, 64)
        case.sync()
        for addr in (blk.ECC_LOG, blk.ECC_CORRECTED, blk.ECC_UNCORRECTABLE, blk.ERRORS, blk.RESULTS,
                     blk.IRQ_STATUS):
            case.read(addr)
        case.irq()
        case.write(blk.IRQ_STATUS, blk.IRQ_MASK)
        case.irq()

    def repair(slot, positions):
        case.comment("repair: read the log, disable, wait for the gather, rewrite, enable")
        case.read(blk.ECC_LOG)
        case.write(blk.SLOT_CTRL[slot], 0)
        case.read(blk.STATUS, 1 << (3 + slot))
        for position in positions:
            case.memory_write(slot, position, codes[slot].columns[position])
        case.write(blk.SLOT_CTRL[slot], 1)

    for slot, single, note in ((0, 6, "the same row"), (1, 200, "a later row")):
        case.comment(f"slot {slot}: two bits in column 3, one bit in column {single}, {note}")
        case.flip_column(slot, 3, 5)
        case.flip_column(slot, 3, 19)
        case.flip_column(slot, single, 34)
        job(slot)
        repair(slot, [3])
        case.comment("the job decodes, and its corrected column does not displace the logged one")
        job(slot)
        case.comment("VALID cleared: the corrected column is logged")
        case.write(blk.ECC_LOG, blk.ECC_LOG_VALID)
        case.read(blk.ECC_LOG)
        job(slot)
        case.comment("an uncorrectable column overwrites a logged corrected one")
        case.flip_column(slot, 1, 0)
        case.flip_column(slot, 1, 38)
        job(slot)
        repair(slot, [1])
        case.flip_column(slot, single, 34)
        job(slot)
        clear_ecc(case)

    case.comment("slot 0: row 0 column 4, row 1 columns 9 and 12 uncorrectable, row 1 column 15 corrected")
    for position, bits in ((4, (0, 1)), (9, (7, 30)), (12, (2, 36)), (15, (20,))):
        for bit in bits:
            case.flip_column(0, position, bit)
    job(0)
    repair(0, [4, 9, 12])
    case.flip_column(0, 15, 20)
    job(0)
    case.read(blk.ECC_LOG)
    return case


def directed_ecc_log_clear():
    case = Case("directed_ecc_log_clear", "ECC_LOG.VALID cleared while gather meets corrected columns over a "
                "logged uncorrectable one", seed=641)
    case.plusargs = ["+src_gap=0", "+sink_stall=0"]
    golay = code_set.golay24()
    wide = code_set.random256()
    case.load_slot(0, golay)
    case.load_slot(1, wide)
    frames = [iter(sweep(golay, (4,), 30, 641)), iter(sweep(wide, (6,), 30, 642))]
    case.comment("slot 0: two bits in column 5, slot 1: one bit in one column of every row")
    case.flip_column(0, 5, 3)
    case.flip_column(0, 5, 21)
    for row in range(wide.n // 8):
        case.flip_column(1, 8 * row + row % 8, 10)

    # A clear before the first corrected event leaves the last one logged, and
    # a clear after the last leaves the uncorrectable entry without VALID.
    for delay in range(1, 76, 3):
        case.comment(f"uncorrectable column logged, VALID cleared {delay} cycles after the last beat of a "
                     "slot 1 frame")
        case.send(next(frames[0]), 0, 64)
        case.sync()
        case.read(blk.ECC_LOG)
        cleared_first = copy.deepcopy(case.block)
        cleared_first.write(blk.ECC_LOG, blk.ECC_LOG_VALID)
        beats = case.frame_beats(next(frames[1]), 1, 64)
        for tdata, tlast, tuser in beats:
            cleared_first.beat(tdata, tlast, tuser)
        case.queue(beats)
        case.sent()
        case.wait(delay)
        case.write(blk.ECC_LOG, blk.ECC_LOG_VALID)
        case.sync()
        case.read_either(blk.ECC_LOG, case.block.read(blk.ECC_LOG)[0], cleared_first.read(blk.ECC_LOG)[0])
        case.read(blk.ECC_CORRECTED)
        case.read(blk.ECC_UNCORRECTABLE)
        case.write(blk.ECC_CORRECTED, 0)
        case.write(blk.ECC_UNCORRECTABLE, 0)
    return case


def directed_abort_ecc():
    case = Case("directed_abort_ecc", "ECC events of a job that an abort reaches in its gather", seed=651)
    case.plusargs = ["+src_gap=0", "+sink_stall=0"]
    golay = code_set.golay24()
    wide = code_set.random256()
    case.load_slot(0, golay)
    case.load_slot(1, wide)
    case.write(blk.IRQ_ENABLE, blk.IRQ_ECC_CORRECTED | blk.IRQ_ECC_UNCORRECTABLE)
    frames = [iter(sweep(golay, (5,), 80, 651)), iter(sweep(wide, (6,), 80, 652))]
    watched = (blk.ECC_LOG, blk.ECC_CORRECTED, blk.ECC_UNCORRECTABLE)
    irq_ecc = blk.IRQ_ECC_CORRECTED | blk.IRQ_ECC_UNCORRECTABLE

    # The aborted gather logs a prefix of its rows, so with one faulty column
    # each register shows either its old value or the event.
    for bits, kind in (((9,), "corrected"), ((9, 30), "uncorrectable")):
        for index, delay in enumerate(range(1, 77, 5)):
            position = (2, 131, 250)[index % 3]
            case.comment(f"{kind} column {position} of slot 1, abort {delay} cycles after the last beat")
            for bit in bits:
                case.flip_column(1, position, bit)
            before = {addr: case.block.read(addr)[0] for addr in watched}
            irq_before = case.block.irq_status
            first = len(case.block.results)
            case.send(next(frames[1]), 1, 64)
            case.sent()
            case.wait(delay)
            case.abort(len(case.block.results))
            case.may_abort(first)
            case.sync()
            for addr in watched:
                case.read_either(addr, case.block.read(addr)[0], before[addr])
            case.read_either(blk.IRQ_STATUS, case.block.irq_status, irq_before, irq_ecc)

            case.comment("repair, clear, then a slot 0 job with one corrected column")
            for bit in bits:
                case.flip_column(1, position, bit)
            clear_ecc(case)
            case.flip_column(0, 11, 4)
            case.send(next(frames[0]), 0, 64)
            case.sync()
            ecc_registers(case)
            case.flip_column(0, 11, 4)
            clear_ecc(case)
    return case


def directed_ecc_saturate():
    case = Case("directed_ecc_saturate", "ECC_CORRECTED saturating at 0xFFFF over 257 jobs", seed=671)
    case.plusargs = ["+src_gap=0", "+sink_stall=0"]
    wide = code_set.random256()
    case.load_slot(0, wide)
    frames = iter(sweep(wide, (7,), 258, 671))
    case.comment("one bit of every column, so each job gives 256 corrected events")
    for position in range(wide.n):
        case.flip_column(0, position, position % 39)
    for _ in range(257):
        case.send(next(frames), 0, 64)
    case.sync()
    for addr in (blk.ECC_CORRECTED, blk.ECC_UNCORRECTABLE, blk.ECC_LOG):
        case.read(addr)
    case.write(blk.ECC_CORRECTED, 0)
    case.read(blk.ECC_CORRECTED)
    case.send(next(frames), 0, 64)
    case.sync()
    case.read(blk.ECC_CORRECTED)
    return case


def directed_unused_columns():
    case = Case("directed_unused_columns", "last-row columns at or above n left at power-up contents",
                seed=521)
    case.notes.append("Meant for a start from random state: nothing is written at or above n.")
    short = code_set.random_code(17, 9, 521)
    case.load_slot(0, code_set.bch127())
    case.load_slot(1, short)
    for soft in sweep(code_set.bch127(), (5, 6), 10, 521):
        case.send(soft, 0, 64)
    for soft in sweep(short, (3, 5), 10, 522):
        case.send(soft, 1, 64)
    case.sync()
    ecc_registers(case)
    case.comment("flips in unused columns change nothing")
    for position, bit in ((127, 0), (127, 5), (127, 38)):
        case.flip_column(0, position, bit)
    for position, bit in ((17, 1), (17, 2), (23, 30), (100, 3)):
        case.flip_column(1, position, bit)
    for soft in sweep(code_set.bch127(), (5,), 4, 523):
        case.send(soft, 0, 64)
    for soft in sweep(short, (5,), 4, 524):
        case.send(soft, 1, 64)
    case.sync()
    ecc_registers(case)
    return case


# -----------------------------------------------------------------------------
# Latency and abort
# -----------------------------------------------------------------------------
def directed_single_flips():
    code = code_set.random256()
    case = Case("directed_single_flips", "single flips at ranks 16 and 18 at n = 256, LIM 64", seed=531)
    case.plusargs = [f"+max_latency_base={LATENCY_BASE}", "+src_gap=0", "+sink_stall=0"]
    case.load_slot(0, code)
    rng = case.rng
    for rank, heads in ((16, 9), (18, 11), (9, 2), (40, reference.head_count(40, 64)), (1, 1)):
        for _ in range(3):
            mag = distinct_mag(code, rng)
            soft = ranked_frame(code, rng, mag, [rank])
            result = expect_guess(job_result(case, 0, soft, 64), ranks=[rank])
            if result.heads != heads:
                raise RuntimeError(f"flip at rank {rank} gives H = {result.heads}, not {heads}")
            case.send(soft, 0, 64, note=f"flip at rank {rank}, H = {heads}")
    case.sync()
    return case


def late_head_mag(code, rng, rank):
    """Magnitudes that put one position at the given rank, with every more
    reliable position well above it."""
    positions = rng.permutation(code.n)
    mag = np.empty(code.n, dtype=np.int64)
    mag[positions[: rank - 1]] = rng.integers(1, 9, size=rank - 1)
    mag[positions[rank - 1]] = 12
    mag[positions[rank:]] = rng.integers(20, 31, size=code.n - rank)
    return mag


def heads_before(head, cap):
    """Heads of the same weight that the search order puts before this one."""
    heads = sorted(reference.distinct_partitions(sum(head), cap, reference.HEAD_PART_MIN))
    return heads.index(tuple(head))


def directed_late_head():
    code = code_set.random256()
    lim = 64
    case = Case("directed_late_head", "single flips at ranks 64, 60 and 40 at n = 256, LIM 64", seed=611)
    case.plusargs = [f"+max_latency_base={LATENCY_BASE}", "+src_gap=0", "+sink_stall=0"]
    case.load_slot(0, code)
    rng = case.rng
    for rank in (64, 60, 40):
        result = None
        while result is None or result.decoding.guess.ranks != (rank,):
            soft = ranked_frame(code, rng, late_head_mag(code, rng, rank), [rank])
            result = job_result(case, 0, soft, lim)
        before = heads_before((rank,), min(code.n, lim))
        note = f"flip at rank {rank}: H = {result.heads}, heads of weight {rank} before ({rank}) = {before}"
        case.notes.append(note)
        case.send(soft, 0, lim, note=note)
        case.sync()
    return case


def directed_abort():
    case = Case("directed_abort", "abort under backpressure returns every accepted job once", seed=541)
    # Every result here has five beats, so the FIFO holds exactly two
    narrow = code_set.ebch256()
    wide = code_set.random256()
    case.load_slot(0, narrow)
    case.load_slot(1, wide)
    case.write(blk.IRQ_ENABLE, blk.IRQ_ABORT_DONE)
    frames = [iter(sweep(narrow, (6,), 60, 541)), iter(sweep(wide, (6,), 60, 542))]

    def job(slot):
        return case.send(next(frames[slot]), slot, 48)

    def after():
        case.comment("traffic after the abort")
        job(0)
        job(1)
        case.sync()
        for addr in (blk.STATUS, blk.ERRORS, blk.RESULTS, blk.JOBS_ADMITTED):
            case.read(addr)
        case.read(blk.IRQ_STATUS)
        case.irq()
        case.write(blk.IRQ_STATUS, blk.IRQ_MASK)

    case.comment("abort with nothing in flight")
    case.write(blk.CONTROL, 1)
    case.wait(4)
    case.read(blk.IRQ_STATUS)
    case.irq()
    case.write(blk.IRQ_STATUS, blk.IRQ_MASK)

    for stall in (0, 3):
        case.comment(f"stream stalled after {stall} beats: two results in the FIFO, two jobs aborted")
        case.sink_hold(stall)
        for index in range(4):
            job(index % 2)
        committed = len(case.block.results) - 2
        case.wait(4000)
        case.comment("a fifth first beat, held for admission, is kept and decodes after the abort")
        job(0)
        case.wait(100)
        case.expect_register(blk.STATUS, 0x2, 0x1F)
        case.abort(committed, committed + 2)
        # JOBS is left out here and checked in directed_abort_jobs
        case.wait(20)
        case.expect_register(blk.STATUS, 0x4, 0x1C)
        case.comment("a second abort while pending changes nothing")
        case.lines.append(f"W {blk.CONTROL:03x} 00000001")
        case.wait(20)
        case.expect_register(blk.STATUS, 0x4, 0x1C)
        case.sink_release()
        after()

    case.comment("frame being received: aborted, the rest discarded")
    beats = case.frame_beats(next(frames[1]), 1, 48)
    case.queue(beats[:10])
    case.sent()
    case.wait(10)
    case.abort(len(case.block.results))
    case.queue(beats[10:])
    after()
    case.read(blk.BEATS_DISCARDED)

    case.comment("abort swept across a long job and a short one behind it")
    for delay in (1, 40, 90, 300, 1000, 2500, 4000):
        first = len(case.block.results)
        mag = distinct_mag(wide, case.rng)
        case.send(ranked_frame(wide, case.rng, mag, [250, 251, 252]), 1, 64, note=f"abandoned job, abort {delay} "
                  "cycles after queuing")
        job(0)
        case.wait(delay)
        case.abort(len(case.block.results))
        case.may_abort(first)
        case.sync()
        case.comment("counters depend on where the abort fell, so only traffic is checked")
        job(0)
        job(1)
        case.sync()
        case.write(blk.IRQ_STATUS, blk.IRQ_MASK)
    return case


def directed_abort_jobs():
    case = Case("directed_abort_jobs", "STATUS.JOBS and ABORT_PENDING while aborted results wait", seed=621)
    # Every result here has five beats, so the FIFO holds exactly two
    narrow = code_set.ebch256()
    wide = code_set.random256()
    case.load_slot(0, narrow)
    case.load_slot(1, wide)
    case.write(blk.IRQ_ENABLE, blk.IRQ_ABORT_DONE)
    frames = [iter(sweep(narrow, (6,), 60, 621)), iter(sweep(wide, (6,), 60, 622))]

    def job(slot):
        return case.send(next(frames[slot]), slot, 48)

    def settled():
        case.sync()
        for addr in (blk.STATUS, blk.ERRORS, blk.RESULTS, blk.JOBS_ADMITTED, blk.IRQ_STATUS):
            case.read(addr)
        case.irq()
        case.write(blk.IRQ_STATUS, blk.IRQ_MASK)

    for stall, waiting in ((0, 2), (3, 2), (0, 1), (4, 1)):
        aborted = "two jobs" if waiting == 2 else "one job"
        case.comment(f"stream stalled after {stall} beats: two results in the FIFO, {aborted} aborted")
        case.sink_hold(stall)
        for index in range(2 + waiting):
            job(index % 2)
        committed = len(case.block.results) - waiting
        case.wait(4000)
        case.expect_register(blk.STATUS, waiting, 0x1F)
        if waiting == 2:
            case.comment("a first beat held for admission")
            job(0)
            case.wait(100)
            case.expect_register(blk.STATUS, waiting, 0x1F)
        case.abort(committed, committed + waiting)
        case.comment("aborted jobs stay in flight until their results are committed")
        case.wait(20)
        case.expect_register(blk.STATUS, 0x4 | waiting, 0x1F)
        case.lines.append(f"W {blk.CONTROL:03x} 00000001")
        case.wait(20)
        case.expect_register(blk.STATUS, 0x4 | waiting, 0x1F)
        case.sink_release()
        settled()

    case.comment("abort of a job in search with the stream ready: pending or already done")
    for delay in (300, 1500):
        mag = distinct_mag(wide, case.rng)
        soft = ranked_frame(wide, case.rng, mag, [250, 251, 252])
        expect_guess(job_result(case, 1, soft, 64), found=False)
        case.send(soft, 1, 64, note="abandoned after 3,126 heads")
        case.sent()
        case.wait(delay)
        case.abort(len(case.block.results) - 1)
        case.read_either(blk.STATUS, 0x5, 0x0, 0x1F)
        settled()
    return case


def directed_abort_timing():
    case = Case("directed_abort_timing", "aborts at each cycle around the end of a short job, and with the "
                "result FIFO full", seed=661)
    case.plusargs = ["+src_gap=0", "+sink_stall=0"]
    short = code_set.hamming16()
    wide = code_set.random256()
    case.load_slot(0, short)
    case.load_slot(1, wide)
    frames = [iter(sweep(short, (4,), 120, 661)), iter(sweep(wide, (6,), 20, 662))]

    case.comment("abort 1 to 80 cycles after the last beat of a hamming16 frame")
    for delay in range(1, 81):
        first = len(case.block.results)
        case.send(next(frames[0]), 0, 40)
        case.sent()
        case.wait(delay)
        case.abort(len(case.block.results))
        case.may_abort(first)
        case.sync()
    case.write(blk.IRQ_STATUS, blk.IRQ_MASK)

    case.comment("two results held in the FIFO and no job in flight: the abort completes at once")
    case.sink_hold(0)
    for _ in range(2):
        case.send(next(frames[1]), 1, 48)
    case.wait(2000)
    case.expect_register(blk.STATUS, 0x0, 0x1F)
    case.abort(len(case.block.results))
    case.wait(4)
    case.expect_register(blk.STATUS, 0x0, 0x1F)
    case.read(blk.IRQ_STATUS)
    case.sink_release()
    case.sync()
    case.send(next(frames[0]), 0, 40)
    case.sync()
    return case


def directed_saturated_beats():
    case = Case("directed_saturated_beats", "saturated results of 1 + ceil(n/64) beats for n from 16 to 256",
                seed=631)
    codes = [
        code_set.hamming16(),
        code_set.golay24(),
        code_set.random_code(64, 20, 631),
        code_set.random_code(65, 24, 632),
        code_set.bch127(),
        code_set.random_code(128, 32, 633),
        code_set.random_code(129, 16, 634),
        code_set.random_code(192, 32, 635),
        code_set.random_code(193, 28, 636),
        code_set.random256(),
    ]
    rng = case.rng
    case.set_sat_limit(2)
    case.read(blk.CONFIG)
    for index, code in enumerate(codes):
        slot = index % 2
        case.sync()
        case.load_slot(slot, code)
        for saturated, lim, errors, note in (
            (3, 64, [1], "saturated, matched"),
            (3, 0, [1], "saturated, abandoned"),
            (code.n, 64, [], "every symbol saturated"),
            (2, 64, [1], "at SAT_LIMIT, decoded"),
        ):
            mag = distinct_mag(code, rng)
            mag[rng.choice(code.n, size=saturated, replace=False)] = 31
            soft = ranked_frame(code, rng, mag, errors)
            result = job_result(case, slot, soft, lim)
            if (result.outcome == blk.OUTCOME_SATURATED) != (saturated > 2):
                raise RuntimeError(f"{code.name}: {note} gives outcome {result.outcome}")
            case.send(soft, slot, lim, note=f"{code.name}, {note}, {len(result.beats())} beats")
    case.sync()
    case.read(blk.RESULTS)
    return case


def directed_reload():
    case = Case("directed_reload", "reload of slot 1 while slot 0 decodes, then interleaved jobs", seed=551)
    case.plusargs = list(BACKPRESSURE)
    first = code_set.ebch256()
    golay = code_set.golay24()
    case.load_slot(0, first)
    case.load_slot(1, golay)
    frames = iter(sweep(first, (5, 6), 200, 551))
    golay_frames = iter(sweep(golay, (3,), 40, 552))
    for _ in range(10):
        case.send(next(golay_frames), 1, 64)
    for round_index, code in enumerate((code_set.bch127(), code_set.hamming16(), code_set.random256())):
        case.sync()
        case.comment(f"slot 0 busy while slot 1 takes {code.name}")
        for _ in range(20):
            case.send(next(frames), 0, 64)
        case.write(blk.SLOT_CTRL[1], 0)
        case.read(blk.SLOT_CTRL[1])
        case.load_slot(1, code)
        others = iter(sweep(code, (5, 6), 30, 553 + round_index))
        for index in range(30):
            case.send(next(frames), 0, 64)
            case.send(next(others), 1, 64)
    case.sync()
    case.read(blk.RESULTS)
    return case


# -----------------------------------------------------------------------------
# Registers, interrupt and reset
# -----------------------------------------------------------------------------
def directed_registers():
    case = Case("directed_registers", "reset values, field masks, strobes, PSLVERR and counters", seed=561)
    case.drive_prot()
    golay = code_set.golay24()
    registers = (blk.ID, blk.CONTROL, blk.STATUS, blk.CONFIG, *blk.SLOT_CTRL, *blk.SLOT_GEOM, blk.MEM_ADDR,
                 blk.MEM_CMD, blk.MEM_STATUS, blk.MEM_DATA, blk.ECC_LOG, blk.ECC_CORRECTED,
                 blk.ECC_UNCORRECTABLE, blk.JOBS_ADMITTED, blk.RESULTS, blk.ERRORS, blk.BEATS_DISCARDED,
                 blk.IRQ_STATUS, blk.IRQ_ENABLE)
    case.comment("reset values")
    for addr in registers:
        case.read(addr)
    case.comment("unmapped addresses")
    for addr in (0x018, 0x01C, 0x028, 0x02C, 0x03C, 0x044, 0x048, 0x04C, 0x05C, 0x078, 0x07C, 0x080, 0xFFC):
        case.read(addr)
        case.write(addr, 0xFFFFFFFF)
    case.comment("PADDR[1:0] ignored")
    case.lines.append(f"R {blk.ID + 2:03x} {blk.ID_VALUE:08x} ffffffff")
    case.comment("all ones and all zeros")
    for addr in (blk.CONFIG, *blk.SLOT_CTRL, *blk.SLOT_GEOM, blk.MEM_ADDR, blk.MEM_DATA, blk.IRQ_ENABLE):
        case.write(addr, 0xFFFFFFFF)
        case.read(addr)
        case.write(addr, 0)
        case.read(addr)
    case.comment("read-only registers ignore writes")
    for addr in (blk.ID, blk.STATUS, blk.MEM_STATUS):
        case.write(addr, 0xFFFFFFFF)
        case.read(addr)
    case.comment("byte strobes")
    case.write(blk.MEM_DATA, 0x11223344)
    for strb in (0x1, 0x2, 0x4, 0x8, 0x5, 0xA, 0x0):
        case.write(blk.MEM_DATA, 0xA5C3E1F0 ^ strb, strb)
        case.read(blk.MEM_DATA)
    case.write(blk.CONFIG, 0x0000AB00, 0x2)
    case.read(blk.CONFIG)
    case.write(blk.CONFIG, 0x00010000, 0x4)
    case.read(blk.CONFIG)
    case.write(blk.SLOT_GEOM[0], 0x00200110, 0x3)
    case.read(blk.SLOT_GEOM[0])
    case.write(blk.SLOT_GEOM[0], 0x00200110, 0x4)
    case.read(blk.SLOT_GEOM[0])
    case.write(blk.CONFIG, 0x0001FF00)

    case.comment("geometry is writable only while the slot is disabled")
    case.load_slot(0, golay)
    case.write_error(blk.SLOT_GEOM[0], blk.geom_word(30, 5))
    case.read(blk.SLOT_GEOM[0])
    case.comment("MEM_CMD with both or neither bit, and a write to an enabled slot")
    for command in (0, 3, 4, 0xFFFFFFFC, 0xFFFFFFFF):
        case.write_error(blk.MEM_CMD, command)
    case.write(blk.MEM_ADDR, 3)
    case.write(blk.MEM_DATA, 0xDEADBEEF)
    case.write_error(blk.MEM_CMD, blk.CMD_WRITE)
    case.memory_read(0, 3)
    case.comment("MEM_ADDR selects slot 1 by bit 16; slot 1 is disabled so a write goes ahead")
    case.memory_write(1, 200, 0x89ABCDEF)
    case.memory_read(1, 200)
    case.memory_read(0, 23)
    case.memory_write(1, 0xFF, 0x7)
    case.memory_read(1, 0xFF)
    case.lines.append(f"W {blk.MEM_CMD:03x} {0xFFFFFFF6:08x}")
    case.block.write(blk.MEM_CMD, 0xFFFFFFF6)
    case.read(blk.MEM_STATUS)
    case.read(blk.MEM_DATA)

    case.comment("counters: jobs, results, errors, discarded beats")
    frames = iter(sweep(golay, (4,), 20, 561))
    for _ in range(3):
        case.send(next(frames), 0, 64)
    case.send(next(frames), 1, 64)
    case.queue([[0x77, 1, 0], [0x78, 1, 0]])
    case.sync()
    for addr in (blk.JOBS_ADMITTED, blk.RESULTS, blk.ERRORS, blk.BEATS_DISCARDED, blk.IRQ_STATUS):
        case.read(addr)
    case.comment("WC counters cleared by a write with any strobe, kept with none")
    for addr in (blk.JOBS_ADMITTED, blk.RESULTS, blk.ERRORS, blk.BEATS_DISCARDED):
        case.write(addr, 0, 0x0)
        case.read(addr)
        case.write(addr, 0, 0x8)
        case.read(addr)
    case.comment("W1C of IRQ_STATUS and ECC_LOG.VALID")
    case.write(blk.IRQ_STATUS, blk.IRQ_JOB_ERROR)
    case.read(blk.IRQ_STATUS)
    case.write(blk.IRQ_STATUS, blk.IRQ_RESULT, 0x2)
    case.read(blk.IRQ_STATUS)
    case.write(blk.IRQ_STATUS, blk.IRQ_MASK)
    case.read(blk.IRQ_STATUS)
    case.flip_column(0, 4, 6)
    case.send(next(frames), 0, 64)
    case.sync()
    case.read(blk.ECC_LOG)
    case.write(blk.ECC_LOG, 0x7FFFFFFF)
    case.read(blk.ECC_LOG)
    case.write(blk.ECC_LOG, 0x80000000, 0x7)
    case.read(blk.ECC_LOG)
    case.write(blk.ECC_LOG, 0x80000000)
    case.read(blk.ECC_LOG)
    case.write(blk.ECC_CORRECTED, 0, 0x1)
    case.read(blk.ECC_CORRECTED)
    case.read(blk.STATUS)
    return case


def directed_interrupt():
    case = Case("directed_interrupt", "each interrupt source, enable and W1C against the irq pin", seed=571)
    golay = code_set.golay24()
    case.load_slot(0, golay)
    frames = iter(sweep(golay, (4,), 20, 571))
    case.irq()
    for source in (blk.IRQ_RESULT, blk.IRQ_ECC_CORRECTED, blk.IRQ_ECC_UNCORRECTABLE, blk.IRQ_JOB_ERROR,
                   blk.IRQ_ABORT_DONE):
        case.comment(f"source {source:02x}")
        case.write(blk.IRQ_ENABLE, source)
        case.irq()
        if source == blk.IRQ_RESULT:
            case.send(next(frames), 0, 64)
        elif source == blk.IRQ_ECC_CORRECTED:
            case.flip_column(0, 11, 3)
            case.send(next(frames), 0, 64)
        elif source == blk.IRQ_ECC_UNCORRECTABLE:
            case.flip_column(0, 11, 3)
            case.flip_column(0, 12, 3)
            case.flip_column(0, 12, 4)
            case.send(next(frames), 0, 64)
        elif source == blk.IRQ_JOB_ERROR:
            case.flip_column(0, 12, 3)
            case.flip_column(0, 12, 4)
            case.send(next(frames), 1, 64)
        else:
            case.write(blk.CONTROL, 1)
            case.wait(4)
        case.sync()
        case.read(blk.IRQ_STATUS)
        case.irq()
        case.write(blk.IRQ_ENABLE, blk.IRQ_MASK & ~source)
        case.irq()
        case.write(blk.IRQ_ENABLE, source)
        case.write(blk.IRQ_STATUS, source)
        case.irq()
        case.write(blk.IRQ_STATUS, blk.IRQ_MASK)
        case.irq()
    return case


def directed_reset():
    case = Case("directed_reset", "reset in mid-traffic and an access in the first cycle after it", seed=581)
    case.plusargs = ["+sink_stall=20"]
    golay = code_set.golay24()
    wide = code_set.random256()
    frames = [iter(sweep(golay, (4,), 200, 581)), iter(sweep(wide, (6,), 200, 582))]

    def restore():
        case.write(blk.SLOT_GEOM[0], blk.geom_word(golay.n, golay.r))
        case.write(blk.SLOT_CTRL[0], 1)
        case.write(blk.SLOT_GEOM[1], blk.geom_word(wide.n, wide.r))
        case.write(blk.SLOT_CTRL[1], 1)

    def decode_after():
        case.send(next(frames[0]), 0, 64)
        case.send(next(frames[1]), 1, 64)
        case.sync()
        for addr in (blk.JOBS_ADMITTED, blk.RESULTS, blk.ERRORS, blk.BEATS_DISCARDED):
            case.read(addr)

    case.load_slot(0, golay)
    case.load_slot(1, wide)
    decode_after()

    case.comment("reset in mid-frame; the rest of the frame is discarded")
    beats = case.frame_beats(next(frames[1]), 1, 64)
    case.queue(beats[:12])
    case.sent()
    case.reset(3)
    case.read(blk.STATUS)
    case.read(blk.SLOT_CTRL[0])
    case.read(blk.SLOT_GEOM[1])
    restore()
    case.queue(beats[12:])
    case.sync()
    case.read(blk.BEATS_DISCARDED)
    decode_after()

    for delay in (5, 30, 60, 100, 160, 250, 400):
        case.comment(f"reset {delay} cycles into a burst of jobs, with an access in the first cycle after")
        for index in range(4):
            case.send(next(frames[index % 2]), index % 2, 64)
        case.wait(delay)
        case.reset(1 + delay % 3, access=True)
        case.comment("slots come back disabled, so that frame gets a configuration error")
        case.send(next(frames[delay % 2]), delay % 2, 64)
        if delay % 2:
            case.write(blk.IRQ_ENABLE, blk.IRQ_RESULT)
        else:
            case.read(blk.ID)
        case.sync()
        case.irq()
        restore()
        decode_after()

    case.comment("memories survive reset")
    for slot, position in ((0, 0), (0, 23), (1, 0), (1, 137), (1, 255)):
        case.memory_read(slot, position)
    case.comment("reset with the result stream stalled")
    case.sink_hold(2)
    for index in range(4):
        case.send(next(frames[index % 2]), index % 2, 64)
    case.wait(3000)
    case.reset(2)
    case.sink_release()
    restore()
    decode_after()
    case.read(blk.IRQ_STATUS)
    return case


def directed_reset_write():
    case = Case("directed_reset_write", "reset cut into a column write", seed=591)
    code = code_set.random_code(64, 32, 591)
    case.load_slot(0, code)
    rng = case.rng
    frames = iter(sweep(code, (5,), 40, 592))
    for position, delay in ((9, 0), (9, 1), (9, 2), (33, 3), (62, 4), (63, 6), (0, 10)):
        case.comment(f"column {position}: reset a quarter period after edge {delay} of the MEM_CMD write")
        case.write(blk.SLOT_CTRL[0], 0)
        new = int(rng.integers(0, 1 << 32))
        case.write(blk.MEM_ADDR, position)
        case.write(blk.MEM_DATA, new)
        old = code.columns[position]
        case.reset_in_write(delay, 3)
        case.comment("the column holds the old or the new value with clean check bits; its row is intact")
        case.write(blk.MEM_ADDR, position)
        case.write(blk.MEM_CMD, blk.CMD_READ)
        case.read_either(blk.MEM_DATA, old, new)
        case.block.mem_data = old
        case.read(blk.MEM_STATUS)
        row_start = position & ~7
        for other in range(row_start, row_start + 8):
            if other != position:
                case.memory_read(0, other)
        case.memory_write(0, position, old)
        case.write(blk.SLOT_GEOM[0], blk.geom_word(code.n, code.r))
        case.write(blk.SLOT_CTRL[0], 1)
        case.send(next(frames), 0, 64)
        case.sync()
    ecc_registers(case)
    return case


def directed_reset_write_load(offsets=(16, 32, 48, 64)):
    case = Case("directed_reset_write_load", "reset between edges of a column write while the other slot "
                "gathers", seed=593)
    case.plusargs = ["+src_gap=0", "+sink_stall=0"]
    case.notes.append("Each sweep steps the reset through every edge of the write and stops at the first "
                      "reset after its end.")
    streamed = code_set.ebch256()
    written = code_set.random256()
    case.load_slot(0, streamed)
    case.load_slot(1, written)
    codes = (streamed, written)
    frames = [iter(sweep(streamed, (8,), 1000, 593)), iter(sweep(written, (6,), 400, 594))]
    position = 75
    row, lane = divmod(position, 8)
    old = written.columns[position]
    new = old
    while new == old:
        new = int(case.rng.integers(0, 1 << 32))

    # Every write is a whole row, so a write that lands elsewhere changes
    # the same lane of another row, if not all of it
    checked = [(1, 8 * row + other) for other in range(8)]
    checked += [(slot, 8 * other + lane) for slot in range(2) for other in range(32) if (slot, other) != (1, row)]

    # The gather of an n = 256 job reads 32 rows once its 32 beats are in
    # and ranked, and the offsets start the write before, during and after it
    for offset in offsets:
        case.comment(f"slot 1 column {position} written {offset} cycles after a slot 0 job is admitted")
        for delay in range(49):
            case.step()
            case.comment(f"reset a quarter period after edge {delay} of the write")
            case.write(blk.SLOT_CTRL[1], 0)
            case.write(blk.MEM_ADDR, position | (1 << 16))
            case.write(blk.MEM_DATA, new)
            for _ in range(2):
                case.send(next(frames[0]), 0, 64)
            case.admitted(1, offset)
            case.reset_in_write(delay, 2)
            case.comment("the column holds its old or its new value, every other column is unchanged")
            for slot, column in checked:
                if (slot, column) == (1, position):
                    case.write(blk.MEM_ADDR, position | (1 << 16))
                    case.write(blk.MEM_CMD, blk.CMD_READ)
                    case.read_either(blk.MEM_DATA, old, new)
                    case.read(blk.MEM_STATUS)
                else:
                    case.memory_read(slot, column)
            case.memory_write(1, position, old)
            for slot in range(2):
                case.write(blk.SLOT_GEOM[slot], blk.geom_word(codes[slot].n, codes[slot].r))
                case.write(blk.SLOT_CTRL[slot], 1)
            for slot in range(2):
                case.send(next(frames[slot]), slot, 64)
            case.sync()
        case.end_sweep()
    case.read(blk.RESULTS)
    return case


def directed_abort_twice():
    case = Case("directed_abort_twice", "abort with nothing in flight, a first beat in the next cycle, and "
                "a second abort 2 to 12 cycles after the first", seed=797)
    case.plusargs = ["+src_gap=0", "+sink_stall=0"]
    golay = code_set.golay24()
    wide = code_set.random256()
    case.load_slot(0, golay)
    case.load_slot(1, wide)
    frames = [iter(sweep(golay, (4,), 60, 797)), iter(sweep(wide, (6,), 60, 798))]
    case.write(blk.IRQ_ENABLE, blk.IRQ_ABORT_DONE)

    # The first beat arrives in the cycle in which the first abort takes
    # effect, so it is held and kept. It is admitted in the next cycle, once
    # that abort has completed, so the second abort finds it in flight.
    for label, slot in (("golay24", 0), ("random256", 1)):
        for spacing in range(2, 13):
            case.comment(f"{label} frame taken in the cycle after the first abort, second abort {spacing} "
                         "cycles after the first")
            for addr in (blk.BEATS_DISCARDED, blk.ERRORS, blk.RESULTS):
                case.write(addr, 0)
            case.write(blk.IRQ_STATUS, blk.IRQ_MASK)
            case.abort_pair(spacing, 1, case.frame_beats(next(frames[slot]), slot, 64))
            case.comment("pending or done right after, done and idle within 11 cycles")
            case.read_either(blk.STATUS, 0x5, 0x0, 0x7)
            case.wait(6)
            case.expect_register(blk.STATUS, 0x0, 0x1F)
            case.sync()
            case.read(blk.IRQ_STATUS)
            case.irq()
            for addr in (blk.BEATS_DISCARDED, blk.ERRORS, blk.RESULTS):
                case.read(addr)
            case.comment("the next frame decodes")
            case.send(next(frames[slot]), slot, 64)
            case.sync()
            case.read(blk.RESULTS)
    return case


# -----------------------------------------------------------------------------
# Specification audit
# -----------------------------------------------------------------------------
def long_frame(case, code, slot, lim=64):
    """A random256 frame abandoned at LIM 64, so its search takes 3,126 heads."""
    mag = distinct_mag(code, case.rng)
    soft = ranked_frame(code, case.rng, mag, [200, 220, 240, 256])
    expect_guess(job_result(case, slot, soft, lim), found=False)
    return soft


def directed_high_bits():
    case = Case("directed_high_bits", "column bits at or above r stored, read back and never decoded", seed=701)
    golay = code_set.golay24()
    parity = code_set.parity16()
    odd = code_set.random_code(130, 17, 702)
    rng = case.rng

    def junk_columns(code):
        upper = MASK32 ^ ((1 << code.r) - 1)
        return [column | (int(rng.integers(0, 1 << 32)) & upper) for column in code.columns]

    case.load_slot(0, golay, columns=junk_columns(golay))
    case.load_slot(1, parity, columns=junk_columns(parity))
    case.comment("APB reads return all 32 bits")
    for slot, position in ((0, 0), (0, 23), (1, 7), (1, 15)):
        case.memory_read(slot, position)
    for soft in sweep(golay, (2, 4), 16, 701):
        case.send(soft, 0, 64)
    for soft in sweep(parity, (1, 3), 8, 702):
        case.send(soft, 1, 64)
    for ranks in ([], [1], [3], [16]):
        case.send(ranked_frame(parity, rng, distinct_mag(parity, rng), ranks), 1, 20,
                  note=f"parity16, error at ranks {ranks}")
    case.sync()
    case.comment("slot 1 reloaded with n = 130, r = 17 and upper bits set")
    case.load_slot(1, odd, columns=junk_columns(odd))
    for soft in sweep(odd, (4, 5), 16, 703):
        case.send(soft, 1, 48)
    case.sync()
    case.read(blk.ERRORS)
    return case


def directed_capture():
    case = Case("directed_capture", "SAT_LIMIT, ENABLE, geometry and columns changed while jobs are in flight",
                seed=711)
    case.plusargs = ["+src_gap=0", "+sink_stall=0"]
    wide = code_set.random256()
    golay = code_set.golay24()
    case.load_slot(0, wide)
    case.load_slot(1, golay)
    rng = case.rng

    def saturate(soft, count):
        soft = soft.copy()
        for position in rng.choice(len(soft), size=count, replace=False):
            soft[position] = 31 if soft[position] >= 0 else -31
        return soft

    for round_index in range(2):
        sat_limit = 511 if round_index == 0 else 0
        case.comment(f"SAT_LIMIT {sat_limit} at admission, changed while the jobs are in flight")
        case.set_sat_limit(sat_limit)
        soft = saturate(long_frame(case, wide, 0), 5)
        result = case.send(soft, 0, 64, note="abandoned random256 job with five saturated symbols")
        case.sent()
        golay_soft = saturate(sweep(golay, (5,), 1, 712 + round_index)[0], 3)
        case.send(golay_soft, 1, 64, note="golay24 job behind it, three saturated symbols")
        case.sent()
        case.comment("the golay24 job is admitted: its geometry and SAT_LIMIT change at once")
        case.set_sat_limit(511 - sat_limit)
        case.write(blk.SLOT_CTRL[1], 0)
        case.write(blk.SLOT_GEOM[1], blk.geom_word(16, 5))
        case.read(blk.SLOT_GEOM[1])
        case.wait(150)
        case.comment("both gathers are over: JOBS = 2, no gather pending")
        case.expect_register(blk.STATUS, 0x2, 0x1F)
        case.comment("slot 0 disabled, reshaped and two of its columns rewritten under the searching job")
        case.write(blk.SLOT_CTRL[0], 0)
        case.write(blk.SLOT_GEOM[0], blk.geom_word(24, 12))
        case.memory_write(0, 3, 0x0BADF00D)
        case.memory_write(0, 200, 0x12345678)
        case.memory_read(0, 200)
        case.sync()
        if result is None or result.outcome != (blk.OUTCOME_ABANDONED if sat_limit else blk.OUTCOME_SATURATED):
            raise RuntimeError("capture frame does not give the intended outcome")
        case.comment("restore both slots")
        case.load_slot(0, wide)
        case.load_slot(1, golay)
        for soft in sweep(wide, (6,), 2, 715 + round_index):
            case.send(saturate(soft, 3), 0, 64)
        case.send(saturate(sweep(golay, (5,), 1, 717 + round_index)[0], 3), 1, 64)
        case.sync()
    case.read(blk.CONFIG)
    return case


def directed_gather_pending():
    case = Case("directed_gather_pending", "a column write refused while a gather of its slot is pending",
                seed=721)
    case.plusargs = ["+src_gap=0", "+sink_stall=0"]
    case.notes.append("Each write follows the last beat of an n = 256 frame by about ten cycles, inside the "
                      "gather of its 32 rows.")
    wide = code_set.random256()
    golay = code_set.golay24()
    case.load_slot(0, wide)
    case.load_slot(1, golay)
    frames = iter(sweep(wide, (6,), 12, 721))
    for index, position in enumerate((3, 131, 255)):
        case.comment(f"slot 0 column {position}: write refused, slot 1 column {5 + index} written meanwhile")
        case.write(blk.MEM_ADDR, position)
        case.write(blk.MEM_DATA, 0x5A5A0000 | position)
        case.write(blk.SLOT_CTRL[1], 0)
        case.send(next(frames), 0, 64)
        case.sent()
        case.write(blk.SLOT_CTRL[0], 0)
        case.expect_register(blk.STATUS, 0x8, 0x8)
        # The model has no gather timing, so the refused write is written here
        case.lines.append(f"WE {blk.MEM_CMD:03x} {blk.CMD_WRITE:08x}")
        case.memory_read(0, position)
        case.memory_write(1, 5 + index, 0xC0DE0000 | index)
        case.memory_read(1, 5 + index)
        case.sync()
        case.read(blk.STATUS, 0x18)
        case.memory_read(0, position)
        case.memory_write(1, 5 + index, golay.columns[5 + index])
        case.write(blk.SLOT_CTRL[0], 1)
        case.write(blk.SLOT_CTRL[1], 1)
        case.send(next(frames), 0, 64)
        case.send(sweep(golay, (4,), 1, 722 + index)[0], 1, 64)
        case.sync()
    ecc_registers(case)
    return case


def directed_discard_sof():
    case = Case("directed_discard_sof", "start of frame ending the discard after a missing TLAST and after an "
                "abort", seed=731)
    golay = code_set.golay24()
    wide = code_set.random256()
    case.load_slot(0, golay)
    case.load_slot(1, wide)
    frames = iter(sweep(golay, (4,), 20, 731))
    wide_frames = iter(sweep(wide, (6,), 6, 732))

    def counters():
        case.sync()
        for addr in (blk.JOBS_ADMITTED, blk.RESULTS, blk.ERRORS, blk.BEATS_DISCARDED):
            case.read(addr)

    case.send(next(frames), 0, 64)
    case.comment("no TLAST on the last beat, two more beats without TLAST, then a start of frame")
    beats = case.frame_beats(next(frames), 0, 64)
    beats[2][1] = 0
    case.queue(beats + [[0x4444, 0, 0], [0x5555, 0, 0]] + case.frame_beats(next(frames), 0, 64))
    counters()
    case.comment("the same on an n = 256 frame, with one more beat")
    beats = case.frame_beats(next(wide_frames), 1, 64)
    beats[31][1] = 0
    case.queue(beats + [[0x6666, 0, 0]] + case.frame_beats(next(frames), 0, 64))
    counters()
    case.comment("frame cut by an abort, five of its beats, then a start of frame without TLAST between")
    beats = case.frame_beats(next(wide_frames), 1, 64)
    case.queue(beats[:10])
    case.sent()
    case.wait(10)
    case.abort(len(case.block.results))
    case.queue(beats[10:15] + case.frame_beats(next(frames), 0, 64))
    counters()
    case.read(blk.IRQ_STATUS)
    case.send(next(wide_frames), 1, 64)
    case.send(next(frames), 0, 64)
    counters()
    return case


def directed_cause_priority():
    case = Case("directed_cause_priority", "frame length errors on a slot with an uncorrectable column in its "
                "last row", seed=741)
    wide = code_set.random256()
    golay = code_set.golay24()
    case.load_slot(0, wide)
    case.load_slot(1, golay)
    frames = iter(sweep(wide, (6,), 12, 741))

    def registers():
        case.sync()
        for addr in (blk.ECC_LOG, blk.ECC_UNCORRECTABLE, blk.ERRORS, blk.RESULTS, blk.BEATS_DISCARDED):
            case.read(addr)

    case.comment("slot 0 column 250, row 31: two bits")
    case.flip_column(0, 250, 6)
    case.flip_column(0, 250, 29)
    case.comment("TLAST on beat 0: length error, and the gather still reaches row 31")
    beats = case.frame_beats(next(frames), 0, 64)
    beats[0][1] = 1
    case.queue(beats[:1])
    registers()
    case.write(blk.ECC_LOG, blk.ECC_LOG_VALID)
    case.comment("TLAST on beat 5")
    beats = case.frame_beats(next(frames), 0, 64)
    beats[5][1] = 1
    case.queue(beats[:6])
    registers()
    case.comment("no TLAST on beat 31, discarded through the next TLAST")
    beats = case.frame_beats(next(frames), 0, 64)
    beats[31][1] = 0
    case.queue(beats + [[0x7777, 1, 0]])
    registers()
    case.comment("start of frame on beat 3: length error, then a whole frame with a code-memory error")
    beats = case.frame_beats(next(frames), 0, 64)
    case.queue(beats[:3] + case.frame_beats(next(frames), 0, 64))
    registers()
    case.comment("a golay24 job decodes meanwhile")
    case.send(sweep(golay, (4,), 1, 742)[0], 1, 64)
    case.sync()
    case.comment("repair column 250")
    case.write(blk.SLOT_CTRL[0], 0)
    case.read(blk.STATUS, 0x8)
    case.memory_write(0, 250, wide.columns[250])
    case.write(blk.SLOT_CTRL[0], 1)
    case.write(blk.ECC_LOG, blk.ECC_LOG_VALID)
    case.comment("a failed job is not searched: a frame abandoned at LIM 127 without its TLAST")
    mag = distinct_mag(wide, case.rng)
    soft = ranked_frame(wide, case.rng, mag, [250, 251, 252, 253])
    beats = case.frame_beats(soft, 0, 127)
    beats[31][1] = 0
    case.queue(beats + [[0x8888, 1, 0]])
    case.send(next(frames), 0, 64, note="a job behind it")
    registers()
    return case


def directed_ecc_triple():
    case = Case("directed_ecc_triple", "three- and four-bit column errors that the SECDED code misreads",
                seed=751)
    golay = code_set.golay24()
    wide = code_set.random256()
    case.load_slot(0, golay)
    case.load_slot(1, wide)
    case.write(blk.IRQ_ENABLE, blk.IRQ_ECC_CORRECTED | blk.IRQ_ECC_UNCORRECTABLE)
    frames = [iter(sweep(golay, (2, 3), 40, 751)), iter(sweep(wide, (5,), 12, 752))]
    patterns = (
        (0, 6, (31, 11, 0), "data h 38, 17, 3: p = 1, s = 52 names no bit, uncorrectable"),
        (0, 9, (31, 36, 35), "data h 38, check bits 4 and 3: s = 62, uncorrectable"),
        (0, 14, (0, 1, 2), "data h 3, 5, 6: s = 0, p = 1, read as an overall-bit error"),
        (0, 17, (0, 1, 4), "data h 3, 5, 9: s = 15, data bit 10 flipped as well"),
        (0, 21, (0, 1, 33), "data h 3, 5 and check bit 1: s = 4, read as a check-bit error"),
        (0, 2, (0, 1, 2, 38), "data h 3, 5, 6 and the overall bit: clean read of wrong data"),
        (1, 77, (31, 11, 0), "slot 1 column 77: s = 52, uncorrectable"),
        (1, 250, (0, 1, 4), "slot 1 column 250: s = 15, data bit 10 flipped as well"),
    )
    for slot, position, bits, note in patterns:
        case.comment(f"slot {slot} column {position}, {note}")
        stored = case.block.memory.stored(slot, position)
        for bit in bits:
            stored ^= 1 << bit
        read = blk.COLUMN.decode(stored)
        for bit in bits:
            case.flip_column(slot, position, bit)
        for _ in range(2):
            case.send(next(frames[slot]), slot, 64)
        case.sync()
        ecc_registers(case)
        case.memory_read(slot, position, check_data=not read.uncorrectable)
        ecc_registers(case)
        for bit in bits:
            case.flip_column(slot, position, bit)
        clear_ecc(case)
    case.read(blk.ERRORS)
    return case


def directed_ecc_uncorrectable_saturate():
    case = Case("directed_ecc_uncorrectable_saturate", "ECC_UNCORRECTABLE saturating at 0xFFFF over 257 jobs",
                seed=761)
    case.plusargs = ["+src_gap=0", "+sink_stall=0"]
    wide = code_set.random256()
    case.load_slot(0, wide)
    frames = iter(sweep(wide, (7,), 258, 761))
    case.comment("two bits of every column, so each job gives 256 uncorrectable events")
    for position in range(wide.n):
        case.flip_column(0, position, position % 39)
        case.flip_column(0, position, (position + 17) % 39)
    for _ in range(257):
        case.send(next(frames), 0, 64)
    case.sync()
    for addr in (blk.ECC_UNCORRECTABLE, blk.ECC_CORRECTED, blk.ECC_LOG, blk.ERRORS, blk.RESULTS):
        case.read(addr)
    case.write(blk.ECC_UNCORRECTABLE, 0)
    case.read(blk.ECC_UNCORRECTABLE)
    case.send(next(frames), 0, 64)
    case.sync()
    case.read(blk.ECC_UNCORRECTABLE)
    return case


def directed_register_access():
    case = Case("directed_register_access", "unmapped writes, PADDR[1:0] on writes, write-only reads and "
                "strobed CONTROL", seed=771)
    case.plusargs = ["+src_gap=0", "+sink_stall=0"]
    case.drive_prot()
    wide = code_set.random256()
    registers = (blk.ID, blk.CONTROL, blk.STATUS, blk.CONFIG, *blk.SLOT_CTRL, *blk.SLOT_GEOM, blk.MEM_ADDR,
                 blk.MEM_CMD, blk.MEM_STATUS, blk.MEM_DATA, blk.ECC_LOG, blk.ECC_CORRECTED,
                 blk.ECC_UNCORRECTABLE, blk.JOBS_ADMITTED, blk.RESULTS, blk.ERRORS, blk.BEATS_DISCARDED,
                 blk.IRQ_STATUS, blk.IRQ_ENABLE)
    case.comment("writes of all ones to every unmapped word up to 0x0FC change no register")
    for addr in range(0, 0x100, 4):
        if addr not in blk.MAPPED:
            case.write(addr, MASK32)
    for addr in registers:
        case.read(addr)

    def unaligned(addr, offset, data):
        case.lines.append(f"W {addr + offset:03x} {data:08x}")
        if case.block.write(addr, data):
            raise ValueError(f"write to {addr:03x} would get PSLVERR")

    case.comment("PADDR[1:0] ignored on writes and reads")
    unaligned(blk.CONFIG, 3, 0x00012300)
    case.read(blk.CONFIG)
    unaligned(blk.IRQ_ENABLE, 1, 0x15)
    case.read(blk.IRQ_ENABLE)
    unaligned(blk.MEM_DATA, 2, 0xCAFEF00D)
    case.lines.append(f"R {blk.MEM_DATA + 1:03x} cafef00d ffffffff")
    case.write(blk.CONFIG, blk.CONFIG_RESET)
    case.write(blk.IRQ_ENABLE, 0)

    case.comment("byte strobes of IRQ_ENABLE, MEM_ADDR and SLOT_CTRL")
    case.write(blk.IRQ_ENABLE, 0x1F, 0x2)
    case.read(blk.IRQ_ENABLE)
    case.write(blk.MEM_ADDR, 0x000100FF, 0x4)
    case.read(blk.MEM_ADDR)
    case.write(blk.MEM_ADDR, 0x000100FF, 0x1)
    case.read(blk.MEM_ADDR)
    case.write(blk.SLOT_CTRL[1], 0x1, 0xE)
    case.read(blk.SLOT_CTRL[1])

    case.load_slot(0, wide)
    case.comment("write-only registers read as zero after writes")
    case.memory_read(0, 9)
    case.read(blk.MEM_CMD)
    case.write(blk.CONTROL, 1)
    case.wait(4)
    case.read(blk.CONTROL)
    case.read(blk.IRQ_STATUS)
    case.write(blk.IRQ_STATUS, blk.IRQ_MASK)

    case.comment("CONTROL.ABORT written without the strobe of byte 0 under a searching job")
    case.send(long_frame(case, wide, 0), 0, 64)
    case.sent()
    case.wait(200)
    case.write(blk.CONTROL, MASK32, 0xE)
    case.wait(20)
    case.expect_register(blk.STATUS, 0x1, 0x1F)
    case.sync()
    case.read(blk.IRQ_STATUS)
    case.read(blk.ERRORS)
    return case


def directed_abort_bound():
    case = Case("directed_abort_bound", "aborts complete within 11 cycles with the result stream ready, and "
                "clear a pending gather", seed=781)
    case.plusargs = ["+src_gap=0", "+sink_stall=0"]
    case.notes.append("STATUS is read 10 to 12 cycles after the access cycle of the CONTROL write.")
    wide = code_set.random256()
    golay = code_set.golay24()
    case.load_slot(0, golay)
    case.load_slot(1, wide)
    case.write(blk.IRQ_ENABLE, blk.IRQ_ABORT_DONE)
    frames = [iter(sweep(golay, (4,), 20, 781)), iter(sweep(wide, (6,), 20, 782))]

    def abort_and_check(first):
        case.abort(first)
        case.wait(9)
        case.expect_register(blk.STATUS, 0x0, 0x1F)
        case.read(blk.IRQ_STATUS)
        case.irq()
        case.write(blk.IRQ_STATUS, blk.IRQ_MASK)

    def traffic():
        case.send(next(frames[0]), 0, 64)
        case.send(next(frames[1]), 1, 64)
        case.sync()
        for addr in (blk.STATUS, blk.ERRORS, blk.RESULTS, blk.JOBS_ADMITTED):
            case.read(addr)

    case.comment("nothing in flight: done one cycle after the write, read back in the next transfer")
    case.abort(len(case.block.results))
    case.read(blk.IRQ_STATUS)
    case.expect_register(blk.STATUS, 0x0, 0x1F)
    case.write(blk.IRQ_STATUS, blk.IRQ_MASK)

    case.comment("one job searching")
    first = len(case.block.results)
    case.send(long_frame(case, wide, 1), 1, 64)
    case.sent()
    case.wait(200)
    abort_and_check(first)
    traffic()

    case.comment("one job searching and one admitted behind it")
    first = len(case.block.results)
    case.send(long_frame(case, wide, 1), 1, 64)
    case.sent()
    case.send(next(frames[0]), 0, 64)
    case.sent()
    case.wait(60)
    case.expect_register(blk.STATUS, 0x2, 0x1F)
    abort_and_check(first)
    traffic()

    case.comment("abort in the gather of an n = 256 frame: SLOT1_GATHER cleared")
    first = len(case.block.results)
    case.send(next(frames[1]), 1, 64)
    case.sent()
    abort_and_check(first)
    traffic()

    case.comment("abort of a frame being received")
    beats = case.frame_beats(next(frames[1]), 1, 64)
    case.queue(beats[:12])
    case.sent()
    abort_and_check(len(case.block.results))
    case.queue(beats[12:])
    traffic()
    case.read(blk.BEATS_DISCARDED)
    return case


def single_word_code(n, positions):
    """(n, 1) code whose one nonzero word covers the given positions."""
    generator = np.zeros((1, n), dtype=np.uint8)
    generator[0, list(positions)] = 1
    check = np.asarray(code_set.GF2(generator).null_space(), dtype=np.uint8)
    return code_set.Code(f"word{n}", n, 1, check, generator)


def directed_max_weight():
    case = Case("directed_max_weight", "LW 127 at LIM 127 and HW 15 on (17, 1) codes", seed=791)
    rng = case.rng
    mag = rng.permutation(np.arange(2, 19))
    order = reference.rank_order(mag)
    # The nonzero word covers ranks 16 and 17, so the sent ranks match first
    # unless a lighter set differs from them there alone.
    top = single_word_code(17, [int(order[15]), int(order[16])])
    # The nonzero word covers ranks 1 to 8, as in directed_nine_parts
    low = single_word_code(17, [int(order[j]) for j in range(8)])
    case.load_slot(0, top)
    case.load_slot(1, low)
    every = list(range(9, 18))
    for slot, code, ranks, lim, intended in (
        (0, top, list(range(1, 16)), 127, dict(lw=120, ranks=list(range(1, 16)))),
        (0, top, list(range(1, 16)), 120, dict(lw=120)),
        (0, top, list(range(1, 16)), 119, dict(found=False)),
        (1, low, every + [4, 6], 127, dict(lw=127, ranks=every + [4, 6])),
        (1, low, every + [4, 6], 126, dict(found=False)),
        (1, low, every + [1, 3, 6], 127, dict(lw=127, ranks=every + [1, 3, 6])),
        (0, top, [17, 16, 15, 14, 13, 12, 11, 10, 2, 1], 127, dict(lw=78)),
    ):
        soft = ranked_frame(code, rng, mag, ranks)
        result = expect_guess(job_result(case, slot, soft, lim), **intended)
        case.send(soft, slot, lim, note=f"ranks {ranks}, LIM {lim}, LW {result.lw} HW {result.hw}")
    case.sync()
    return case


CASES = {
    "rate_random256": rate,
    "worst_random256": worst,
    "directed_guesses": directed_guesses,
    "directed_ties": directed_ties,
    "directed_nine_parts": directed_nine_parts,
    "directed_magnitudes": directed_magnitudes,
    "directed_codes": directed_codes,
    "directed_saturated": directed_saturated,
    "directed_saturated_beats": directed_saturated_beats,
    "directed_frame_errors": directed_frame_errors,
    "directed_fifo_full": directed_fifo_full,
    "directed_lane_junk": directed_lane_junk,
    "directed_ecc_single": directed_ecc_single,
    "directed_ecc_double": directed_ecc_double,
    "directed_ecc_rmw": directed_ecc_rmw,
    "directed_ecc_log": directed_ecc_log,
    "directed_ecc_log_clear": directed_ecc_log_clear,
    "directed_ecc_saturate": directed_ecc_saturate,
    "directed_abort_ecc": directed_abort_ecc,
    "directed_unused_columns": directed_unused_columns,
    "directed_single_flips": directed_single_flips,
    "directed_late_head": directed_late_head,
    "directed_abort": directed_abort,
    "directed_abort_jobs": directed_abort_jobs,
    "directed_abort_timing": directed_abort_timing,
    "directed_reload": directed_reload,
    "directed_registers": directed_registers,
    "directed_interrupt": directed_interrupt,
    "directed_reset": directed_reset,
    "directed_reset_write": directed_reset_write,
    "directed_reset_write_load": directed_reset_write_load,
    "directed_high_bits": directed_high_bits,
    "directed_capture": directed_capture,
    "directed_gather_pending": directed_gather_pending,
    "directed_discard_sof": directed_discard_sof,
    "directed_cause_priority": directed_cause_priority,
    "directed_ecc_triple": directed_ecc_triple,
    "directed_ecc_uncorrectable_saturate": directed_ecc_uncorrectable_saturate,
    "directed_register_access": directed_register_access,
    "directed_abort_bound": directed_abort_bound,
    "directed_abort_twice": directed_abort_twice,
    "directed_max_weight": directed_max_weight,
}


# -----------------------------------------------------------------------------
# Golay against maximum likelihood
# -----------------------------------------------------------------------------
def golay_ml(frames=20000, ebno=3.0, lim=64, seed=2024):
    code = code_set.golay24()
    soft, sent = channel_frames(code, ebno, frames, seed)
    messages = (np.arange(1 << code.k)[:, None] >> np.arange(code.k)) & 1
    codebook = code.encode(messages)
    best = reference.ml_decode(soft, codebook)
    ml_errors = int(np.count_nonzero((codebook[best] != sent).any(axis=1)))
    grand_errors = 0
    abandoned = 0
    columns = code.columns
    for frame, word in zip(soft, sent):
        decoding = reference.decode((frame < 0).astype(np.uint8), np.minimum(np.abs(frame), 31), columns, lim)
        abandoned += not decoding.guess.found
        bits = [(decoding.codeword >> p) & 1 for p in range(code.n)]
        grand_errors += int(not np.array_equal(bits, word))
    return frames, grand_errors, ml_errors, abandoned


def main():
    parser = argparse.ArgumentParser(description="Write the ORBGRAND top-level cases.")
    parser.add_argument("names", nargs="*", help="cases to write, all when none")
    parser.add_argument("--directory", default=str(CASE_DIR))
    parser.add_argument("--no-ml", action="store_true", help="skip the Golay maximum-likelihood figure")
    args = parser.parse_args()

    builders = dict(CASES)
    for index, entry in enumerate(ACCEPTANCE):
        builders[entry[0]] = functools.partial(acceptance, *entry, 201 + 10 * index)
    selected = args.names or list(builders)
    unknown = [name for name in selected if name not in builders]
    if unknown:
        parser.error(f"unknown case {', '.join(unknown)}")

    for name in selected:
        case = builders[name]()
        case.save(args.directory)
        print(case.summary_line())

    if not args.names and not args.no_ml:
        frames, grand_errors, ml_errors, abandoned = golay_ml()
        print(f"golay24 at 3 dB, LIM 64: {grand_errors} frame errors in {frames} frames "
              f"({abandoned} abandoned), exhaustive ML {ml_errors}, ratio {grand_errors / max(ml_errors, 1):.3f}")


if __name__ == "__main__":
    main()
