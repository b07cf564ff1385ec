#!/usr/bin/env python3
# =============================================================================
# gen_cases.py : top-level test cases from the reference model
# =============================================================================

import argparse
import itertools
import sys
from pathlib import Path

import numpy as np

if __package__ in (None, ""):
    sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
    __package__ = "model"

from . import block as blk  # noqa: E402
from . import channel, codes, patterns  # noqa: E402
from . import decoder as dec  # noqa: E402

CASE_DIR = Path(__file__).resolve().parents[1] / "tests" / "cases"
GENERATOR = "dv/model/gen_cases.py"
MASK32 = 0xFFFFFFFF


# -----------------------------------------------------------------------------
# Case writer
# -----------------------------------------------------------------------------
class Case:
    def __init__(self, name, summary, seed, junk=True):
        self.name = name
        self.summary = summary
        self.block = blk.Block()
        self.rng = np.random.default_rng(seed)
        self.junk = junk
        self.lines = []
        self.plusargs = ""
        self.tag = 0
        self.notes = []
        self.either = set()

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

    def write_error(self, addr, data):
        if not self.block.write(addr, data):
            raise ValueError(f"write to {addr:03x} was expected to fail")
        self.lines.append(f"WE {addr:03x} {data:08x}")

    def read(self, addr, mask=MASK32):
        data, error = self.block.read(addr)
        if error:
            self.lines.append(f"RE {addr:03x}")
        else:
            self.lines.append(f"R {addr:03x} {data & mask:08x} {mask:08x}")
        return data

    def sync(self):
        self.lines.append("S")

    def wait(self, cycles):
        self.lines.append(f"C {cycles:x}")

    def reset(self, cycles):
        self.block.reset()
        self.lines.append(f"RST {cycles:x}")

    def sink_hold(self, beats=0):
        self.lines.append(f"SINK 0 {beats:x}" if beats else "SINK 0")

    def sink_release(self):
        self.lines.append("SINK 1")

    def expect_register(self, addr, value, mask=MASK32):
        """A register at a point the timing fixes but the model cannot see."""
        self.lines.append(f"R {addr:03x} {value & mask:08x} {mask:08x}")

    def expect_status(self, value, mask=MASK32):
        self.expect_register(blk.STATUS, value, mask)

    def may_abort(self, first):
        """Results from index first on may also come back aborted."""
        self.either.update(range(first, len(self.block.results)))

    def flip(self, memory, word, bit):
        self.block.memories.flip(memory, word, bit)
        self.lines.append(f"FLIP {memory:x} {word:x} {bit:x}")

    # setup
    def set_config(self, mag_bits, sat_limit):
        self.write(blk.CONFIG, mag_bits | (sat_limit << 8))

    def memory_write(self, memory, address, data):
        self.write(blk.MEM_ADDR, address | (memory << 16))
        for index in range(4):
            self.write(blk.MEM_DATA[index], (data >> (32 * index)) & MASK32)
        self.write(blk.MEM_CMD, blk.CMD_WRITE)

    def load_slot(self, slot, code, base, enable=True, rows=None):
        self.comment(f"slot {slot}: {code.name} ({code.n},{code.k},{code.d}), pattern base {base}")
        self.write(blk.SLOT_CTRL[slot], 0)
        self.write(blk.SLOT_GEOM[slot], blk.geom_word(code.n, code.k, code.d))
        self.write(blk.SLOT_BASE[slot], base)
        for row, value in enumerate(code.rows if rows is None else rows):
            self.memory_write(slot, row, value)
        if enable:
            self.write(blk.SLOT_CTRL[slot], 1)

    def load_patterns(self, base, masks):
        self.comment(f"pattern entries {base} to {base + len(masks) - 1}")
        padded = list(masks) + [0] * (-len(masks) % 4)
        for offset in range(0, len(padded), 4):
            data = 0
            for lane in range(4):
                data |= padded[offset + lane] << (32 * lane)
            self.memory_write(dec.MEM_PATTERN, (base + offset) // 4, data)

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

    def frame_beats(self, soft, word, beats=None):
        count = (len(soft) + 7) // 8 if beats is None else beats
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
                tuser = int(self.rng.integers(0, 1 << 21)) << 1
            else:
                tuser = 0
            result.append([tdata, int(beat == count - 1), tuser])
        return result

    def frame_lines(self, beats):
        self.lines.append(f"F {len(beats):x}")
        for tdata, tlast, tuser in beats:
            self.lines.append(f"B {tdata:016x} {tlast:x} {tuser:06x}")

    def queue(self, beats):
        self.frame_lines(beats)
        for beat in beats:
            self.block.beat(*beat)

    def send(self, soft, slot, budget, stop, note=None):
        word = dec.JobWord(slot=slot, budget=budget, stop=stop, tag=self.next_tag())
        before = len(self.block.results)
        if note:
            self.comment(note)
        self.queue(self.frame_beats(soft, word))
        return self.block.results[before] if len(self.block.results) > before else None

    # output
    def save(self, directory=CASE_DIR):
        folder = Path(directory) / self.name
        folder.mkdir(parents=True, exist_ok=True)
        header = [
            f"# {self.name} : {self.summary}",
            f"# Generated by {GENERATOR}, do not edit.",
        ]
        header += [f"# {note}" for note in self.notes]
        (folder / "stim.txt").write_text("\n".join(header + self.lines) + "\n")
        expect = []
        for index, result in enumerate(self.block.results):
            line = result.expect_line()
            if index in self.either:
                kind, words = line.split(" ", 1)
                line = f"{kind}A {words}"
            expect.append(line)
        (folder / "expect.txt").write_text("\n".join(header + expect) + "\n")
        plusargs = folder / "plusargs.txt"
        if self.plusargs:
            plusargs.write_text("\n".join(header + [self.plusargs]) + "\n")
        elif plusargs.exists():
            plusargs.unlink()
        return folder


# -----------------------------------------------------------------------------
# Frames
# -----------------------------------------------------------------------------
def random_frames(code, ebno_db, count, seed):
    link = channel.Channel(code.n, code.k, ebno_db, seed)
    rng = np.random.default_rng(seed + 7)
    messages = rng.integers(0, 2, size=(count, code.k))
    return link.transmit(code.encode_array(messages))


def sweep_frames(code, count, seed, low=1, high=5):
    per_step = -(-count // (high - low + 1))
    frames = []
    for step, ebno in enumerate(range(low, high + 1)):
        frames.extend((ebno, soft) for soft in random_frames(code, float(ebno), per_step, seed + 1000 * step))
    return frames[:count]


def setup(case, slot, code_name, base, table_entries, mag_bits=5, sat_limit=0xFF):
    code = codes.get(code_name)
    masks = patterns.read_table(code_name)[:table_entries]
    if (mag_bits, sat_limit) != (5, 0xFF):
        case.set_config(mag_bits, sat_limit)
    case.load_slot(slot, code, base)
    case.load_patterns(base, masks)
    return code


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def hamming74_smoke():
    case = Case("hamming74_smoke", "thesis Hamming (7,4) code, stop off, budget 4", seed=11, junk=False)
    case.read(blk.ID)
    code = setup(case, 0, "hamming74", 0, 16)

    case.comment("frames")
    directed = [
        [20, 20, 20, 20, 20, 20, 20],
        [-20, 18, 16, -14, 12, -10, 8],
        [25, -3, 22, 17, 9, 30, -12],
    ]
    for soft in directed:
        case.send(soft, 0, 4, dec.STOP_OFF)
    for soft in random_frames(code, 2.0, 5, seed=12):
        case.send(soft, 0, 4, dec.STOP_OFF)
    case.sync()
    case.read(blk.RESULTS)
    return case


STOP_LABELS = {dec.STOP_OFF: "stop off", dec.STOP_BGWG: "BGWG", dec.STOP_GMD: "GMD"}


def stop_sweep(name, code_name, stop, seed, count=100):
    code = codes.get(code_name)
    case = Case(name, f"{code.name}, budget 128, {STOP_LABELS[stop]}, 1 to 5 dB", seed=seed)
    setup(case, 0, code_name, 0, 128)
    for ebno, soft in sweep_frames(code, count, seed):
        case.send(soft, 0, 128, stop)

    # GMD seldom fires below 7 dB at the quantizer scale, so its cases end
    # with a short run of quiet frames that exercise the stop path.
    if stop == dec.STOP_GMD:
        case.comment("quiet frames, 9 to 13 dB")
        for ebno, soft in sweep_frames(code, 20, seed + 500, low=9, high=13):
            case.send(soft, 0, 128, stop)
    case.sync()
    case.read(blk.RESULTS)
    return case


def golay_budgets():
    case = Case("golay_budgets", "extended Golay, budgets 1, 3, 128 and 1,024", seed=31)
    code = setup(case, 0, "golay24", 0, 1024)
    frames = sweep_frames(code, 64, 31)
    stops = [dec.STOP_OFF, dec.STOP_BGWG, dec.STOP_GMD, dec.STOP_OFF]
    for index, (ebno, soft) in enumerate(frames):
        budget = (1, 3, 128, 1024)[index % 4]
        case.send(soft, 0, budget, stops[(index // 4) % 4])
    case.sync()
    case.read(blk.RESULTS)
    return case


def golay_mag_bits():
    case = Case("golay_mag_bits", "extended Golay, magnitude bits 3, 4 and 5", seed=41)
    code = setup(case, 0, "golay24", 0, 128)
    frames = sweep_frames(code, 90, 41)
    for group, mag_bits in enumerate((3, 4, 5)):
        case.sync()
        case.comment(f"magnitude bits {mag_bits}")
        case.set_config(mag_bits, 0xFF)
        for index, (ebno, soft) in enumerate(frames[30 * group : 30 * group + 30]):
            case.send(soft, 0, 128, (dec.STOP_OFF, dec.STOP_BGWG, dec.STOP_GMD)[index % 3])
    case.sync()
    case.read(blk.CONFIG)
    return case


# -----------------------------------------------------------------------------
# Directed best and runner-up frames
# -----------------------------------------------------------------------------
def runner_situations(result):
    """Names of the compare situations that one decoded frame reaches."""
    found = []
    best = result.best_index
    runner = result.runner_index
    if best >= 0 and runner >= 0 and best // 4 == runner // 4:
        lams = [entry[0] for entry in result.trace]
        between = lams[min(best, runner) + 1 : max(best, runner)]
        if runner > best and any(lam > lams[runner] for lam in between):
            found.append("runner-up after a worse lane of the best's group")
        elif runner < best:
            found.append("best displaces a best of its own group")
        else:
            found.append("best and runner-up in one group")

    # A tie matters only where it decides the result: a later lane of the
    # best's own group, or a later group, reaches the final best metric.
    lams = [entry[0] for entry in result.trace]
    if best >= 0:
        later = [index for index in range(best + 1, len(lams)) if lams[index] == result.metric]
        if any(index // 4 == best // 4 for index in later):
            found.append("later lane of the best's group ties the best")
        elif later:
            found.append("later group ties the best")
    return found


def certified_situation(result, budget):
    index = result.certified_index
    if index < 0:
        return None
    if index == 0:
        return "certified at pattern 0"
    if index >= budget - 4 and index // 4 == (budget - 1) // 4:
        return "certified in the last group"
    if index % 4 in (1, 2):
        return "certified mid-group"
    return None


def golay_runner():
    case = Case("golay_runner", "extended Golay, best and runner-up directed frames", seed=51)
    code = setup(case, 0, "golay24", 0, 128)
    wanted_stop_off = {
        "best and runner-up in one group": 2,
        "runner-up after a worse lane of the best's group": 3,
        "best displaces a best of its own group": 3,
        "later lane of the best's group ties the best": 3,
        "later group ties the best": 2,
    }
    wanted_stop_on = {"certified at pattern 0": 3, "certified mid-group": 4,
                      "certified in the last group": 3}
    chosen = []
    seed = 5100
    while (any(wanted_stop_off.values()) or any(wanted_stop_on.values())) and seed < 5400:
        for soft in random_frames(code, 1.0 + (seed % 5), 200, seed):
            for budget, stop in ((128, dec.STOP_OFF), (8, dec.STOP_BGWG), (128, dec.STOP_BGWG),
                                 (16, dec.STOP_GMD)):
                job = dec.Job(word=dec.JobWord(0, budget, stop, 0),
                              params=case.block.slots[0].params, mag_bits=5, sat_limit=255,
                              soft=list(soft))
                result, _ = dec.decode(job, case.block.memories)
                if stop == dec.STOP_OFF:
                    hits = [name for name in runner_situations(result) if wanted_stop_off.get(name)]
                    table = wanted_stop_off
                else:
                    name = certified_situation(result, budget)
                    hits = [name] if name and wanted_stop_on.get(name) else []
                    table = wanted_stop_on
                if hits:
                    for name in set(hits):
                        table[name] -= 1
                    chosen.append((soft, budget, stop, hits, result))
                    break
        seed += 1

    for name, left in {**wanted_stop_off, **wanted_stop_on}.items():
        if left > 0:
            case.notes.append(f"search found {left} fewer frames than wanted for: {name}")

    for soft, budget, stop, hits, found in chosen:
        detail = f"best {found.best_index}, runner-up {found.runner_index}"
        if found.certified_index >= 0:
            detail = f"certified at {found.certified_index}"
        result = case.send(soft, 0, budget, stop,
                           note=f"tag {case.tag:02x}, {STOP_LABELS[stop]}, budget {budget}: "
                           + "; ".join(sorted(set(hits))) + f" ({detail})")
        assert result.status() >> 8 == found.status() >> 8
    case.sync()
    return case


def mixed_codes():
    case = Case("mixed_codes", "Golay in slot 0 and (15,7,5) in slot 1, alternating", seed=61)
    golay = setup(case, 0, "golay24", 0, 128)

    case.comment("Golay frames while slot 1 is loaded")
    golay_frames = sweep_frames(golay, 60, 61)
    for ebno, soft in golay_frames[:10]:
        case.send(soft, 0, 128, dec.STOP_BGWG)
    bch = setup(case, 1, "bch15", 512, 128)
    case.sync()

    case.comment("alternating codes, stop on")
    bch_frames = sweep_frames(bch, 50, 62)
    for index in range(50):
        stop = dec.STOP_BGWG if index % 4 < 2 else dec.STOP_GMD
        case.send(golay_frames[10 + index][1], 0, 128, stop)
        case.send(bch_frames[index][1], 1, 128, stop)
    case.sync()
    case.read(blk.RESULTS)
    return case


def saturation():
    case = Case("saturation", "extended Golay at 1 dB with a low SAT_LIMIT", seed=71)
    code = setup(case, 0, "golay24", 0, 128, sat_limit=1)
    frames = random_frames(code, 1.0, 60, 71)
    for index, soft in enumerate(frames[:30]):
        case.send(soft, 0, 128, (dec.STOP_OFF, dec.STOP_BGWG)[index % 2])

    case.sync()
    case.comment("SAT_LIMIT 0")
    case.set_config(5, 0)
    for index, soft in enumerate(frames[30:]):
        case.send(soft, 0, 128, (dec.STOP_BGWG, dec.STOP_GMD)[index % 2])
    case.comment("every symbol saturated, then the three saturating values")
    case.send([-32] * 24, 0, 128, dec.STOP_GMD)
    case.send([31, -31, -32, 30, -30, 29] * 4, 0, 128, dec.STOP_BGWG)

    case.sync()
    case.comment("SAT_LIMIT 24, the most saturated symbols a Golay frame has")
    case.set_config(5, 24)
    case.send([-32] * 24, 0, 128, dec.STOP_GMD)
    case.sync()
    return case


# -----------------------------------------------------------------------------
# Errors
# -----------------------------------------------------------------------------
def golay_frame_beats(case, soft, budget=16, stop=dec.STOP_OFF, slot=0):
    word = dec.JobWord(slot=slot, budget=budget, stop=stop, tag=case.next_tag())
    return case.frame_beats(soft, word)


def frame_errors():
    case = Case("frame_errors", "frame length and configuration errors between good frames", seed=81)
    code = setup(case, 0, "golay24", 0, 128)
    good = iter(random_frames(code, 3.0, 40, 81))
    bad = iter(random_frames(code, 3.0, 20, 82))

    def good_frame():
        case.send(next(good), 0, 16, dec.STOP_BGWG)

    case.comment("stray beats before the first start of frame")
    case.queue([[0x0102030405060708, 0, 0], [0x1112131415161718, 1, 0]])
    case.sync()
    case.read(blk.BEATS_DISCARDED)
    good_frame()

    case.comment("TLAST on beat 1 of 3")
    beats = golay_frame_beats(case, next(bad))
    beats[1][1] = 1
    case.queue(beats[:2])
    good_frame()

    case.comment("TLAST on beat 0")
    beats = golay_frame_beats(case, next(bad))
    beats[0][1] = 1
    case.queue(beats[:1])
    good_frame()

    case.comment("no TLAST on beat 2, then one more beat with TLAST")
    beats = golay_frame_beats(case, next(bad))
    beats[2][1] = 0
    case.queue(beats + [[0x2122232425262728, 1, 0]])
    good_frame()

    case.comment("no TLAST on beat 2, next frame follows at once")
    beats = golay_frame_beats(case, next(bad))
    beats[2][1] = 0
    case.queue(beats)
    good_frame()

    case.comment("start of frame on beat 2 begins the next frame")
    beats = golay_frame_beats(case, next(bad))
    case.queue(beats[:2])
    good_frame()

    case.comment("start of frame on beat 1")
    beats = golay_frame_beats(case, next(bad))
    case.queue(beats[:1])
    good_frame()

    case.comment("slot 1 disabled")
    case.queue(golay_frame_beats(case, next(bad), slot=1))
    good_frame()

    case.comment("reserved stop rule")
    case.queue(golay_frame_beats(case, next(bad), stop=dec.STOP_RESERVED))
    good_frame()

    case.comment("slot 1 at base 900: budget 124 fits, budget 128 does not")
    case.sync()
    case.load_slot(1, code, 900)
    case.load_patterns(900, patterns.read_table("golay24")[:124])
    case.send(next(good), 1, 124, dec.STOP_BGWG)
    case.queue(golay_frame_beats(case, next(bad), budget=128, slot=1))
    good_frame()
    case.send(next(good), 1, 124, dec.STOP_OFF)

    case.comment("slot 1 invalid geometry (d = 0)")
    case.sync()
    case.write(blk.SLOT_CTRL[1], 0)
    case.write(blk.SLOT_GEOM[1], blk.geom_word(24, 12, 0))
    case.write(blk.SLOT_CTRL[1], 1)
    case.queue(golay_frame_beats(case, next(bad), slot=1))
    good_frame()

    case.comment("slot 1 rank shortfall: row 11 repeats row 0")
    case.sync()
    rows = code.rows[:11] + [code.rows[0]]
    case.load_slot(1, code, 900, rows=rows)
    case.queue(golay_frame_beats(case, next(bad), slot=1))
    good_frame()

    case.sync()
    case.read(blk.JOBS_ADMITTED)
    case.read(blk.RESULTS)
    case.read(blk.ERRORS)
    case.read(blk.IRQ_STATUS, blk.IRQ_RESULT | blk.IRQ_JOB_ERROR)
    return case


def sof_while_busy():
    case = Case("sof_while_busy", "start of frame inside a frame while a job reprocesses", seed=91)
    code = setup(case, 0, "golay24", 0, 1024)
    frames = random_frames(code, 2.0, 12, 91)
    case.plusargs = "+src_gap=0 +sink_stall=0"

    for round_index in range(3):
        base = 4 * round_index
        case.comment("long job, then a frame cut short by the next start of frame")
        case.send(frames[base], 0, 1024, dec.STOP_OFF)
        beats = golay_frame_beats(case, frames[base + 1], budget=128)
        case.queue(beats[: 1 + round_index % 2])
        case.send(frames[base + 2], 0, 128, dec.STOP_BGWG)
        case.send(frames[base + 3], 0, 128, dec.STOP_OFF)
        case.sync()
    case.read(blk.ERRORS)
    return case


# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
RESET_VALUES = [
    blk.ID, blk.CONTROL, blk.STATUS, blk.CONFIG, *blk.SLOT_CTRL, *blk.SLOT_GEOM, *blk.SLOT_BASE,
    blk.MEM_ADDR, blk.MEM_CMD, blk.MEM_STATUS, *blk.MEM_DATA, blk.ECC_LOG, blk.ECC_CORRECTED,
    blk.ECC_UNCORRECTABLE, blk.JOBS_ADMITTED, blk.RESULTS, blk.ERRORS, blk.BEATS_DISCARDED,
    blk.IRQ_STATUS, blk.IRQ_ENABLE,
]  # fmt: skip
UNMAPPED = [0x01C, 0x02C, 0x03C, 0x05C, 0x078, 0x07C, 0x080, 0x100, 0x800, 0xFFC]


def registers():
    case = Case("registers", "register reset values, access rules and counters", seed=101)
    block = case.block

    case.comment("reset values")
    for addr in sorted(RESET_VALUES):
        case.read(addr)

    case.comment("unmapped addresses")
    for addr in UNMAPPED:
        case.read(addr)
        case.write_error(addr, 0xFFFFFFFF)

    case.comment("read-only registers ignore writes")
    for addr in (blk.ID, blk.STATUS, blk.MEM_STATUS):
        case.write(addr, 0xFFFFFFFF)
        case.read(addr)

    case.comment("CONFIG: magnitude bits 3 to 5 only")
    for value in (0x1204, 0x3403, 0x0005):
        case.write(blk.CONFIG, value)
        case.read(blk.CONFIG)
    for value in (0x0000, 0x0001, 0x0002, 0x0006, 0x0007, 0x5507):
        case.write_error(blk.CONFIG, value)
        case.read(blk.CONFIG)
    case.comment("CONFIG byte writes")
    case.write(blk.CONFIG, 0x0000FF05)
    case.write(blk.CONFIG, 0x00004200, strb=0x2)
    case.read(blk.CONFIG)
    case.write(blk.CONFIG, 0x00000004, strb=0x1)
    case.read(blk.CONFIG)
    case.write(blk.CONFIG, 0x0000FF05, strb=0xC)
    case.read(blk.CONFIG)
    case.write(blk.CONFIG, 0x0000FF05)

    case.comment("slot registers")
    for slot in (0, 1):
        case.write(blk.SLOT_GEOM[slot], blk.geom_word(24, 12, 8))
        case.write(blk.SLOT_BASE[slot], 0x3FF)
        case.read(blk.SLOT_GEOM[slot])
        case.read(blk.SLOT_BASE[slot])
        case.write(blk.SLOT_GEOM[slot], 0x00001100, strb=0x2)
        case.read(blk.SLOT_GEOM[slot])
        case.write(blk.SLOT_CTRL[slot], 1)
        case.read(blk.SLOT_CTRL[slot])
        case.write_error(blk.SLOT_GEOM[slot], blk.geom_word(15, 7, 5))
        case.write_error(blk.SLOT_BASE[slot], 0x100)
        case.read(blk.SLOT_GEOM[slot])
        case.read(blk.SLOT_BASE[slot])
        case.write(blk.SLOT_CTRL[slot], 0)
        case.write(blk.SLOT_BASE[slot], 0x104)
        case.read(blk.SLOT_BASE[slot])

    case.comment("memory data registers hold any value")
    for index, addr in enumerate(blk.MEM_DATA):
        case.write(addr, 0xA5A5A5A5 ^ (0x11111111 * index))
        case.read(addr)
    case.write(blk.MEM_ADDR, 0xFFFFFFFF)
    case.read(blk.MEM_ADDR, 0x000303FF)

    case.comment("memory commands that get PSLVERR")
    case.write(blk.MEM_ADDR, 0x00000003)
    case.write_error(blk.MEM_CMD, 0)
    case.write_error(blk.MEM_CMD, 3)
    case.write(blk.MEM_ADDR, 0x00030000)
    case.write_error(blk.MEM_CMD, blk.CMD_READ)
    case.write_error(blk.MEM_CMD, blk.CMD_WRITE)
    case.write(blk.MEM_ADDR, 0x00000040)
    case.write_error(blk.MEM_CMD, blk.CMD_READ)
    case.write(blk.MEM_ADDR, 0x00010040)
    case.write_error(blk.MEM_CMD, blk.CMD_WRITE)
    case.write(blk.MEM_ADDR, 0x00020100)
    case.write_error(blk.MEM_CMD, blk.CMD_READ)

    case.comment("generator write refused while the slot is enabled, read allowed")
    case.write(blk.SLOT_CTRL[1], 1)
    case.write(blk.MEM_ADDR, 0x00010005)
    case.write_error(blk.MEM_CMD, blk.CMD_WRITE)
    case.write(blk.MEM_CMD, blk.CMD_READ)
    case.write(blk.SLOT_CTRL[1], 0)

    case.comment("generator row write and read back")
    row = 0x0123456789ABCDEF_FEDCBA9876543210
    case.memory_write(0, 63, row)
    for addr in blk.MEM_DATA:
        case.write(addr, 0)
    case.write(blk.MEM_CMD, blk.CMD_READ)
    for addr in blk.MEM_DATA:
        case.read(addr)
    case.read(blk.MEM_STATUS)

    case.comment("pattern word: bits 31:24 ignored and read as zero")
    case.write(blk.MEM_ADDR, 0x000200FF)
    for index, addr in enumerate(blk.MEM_DATA):
        case.write(addr, 0xFF000000 | (0x0A0B0C + index))
    case.write(blk.MEM_CMD, blk.CMD_WRITE)
    for addr in blk.MEM_DATA:
        case.write(addr, 0xFFFFFFFF)
    case.write(blk.MEM_CMD, blk.CMD_READ)
    for addr in blk.MEM_DATA:
        case.read(addr)

    case.comment("single flip: corrected on an APB read, not logged")
    case.flip(dec.MEM_PATTERN, 0xFF, 30 * 2 + 7)
    case.write(blk.MEM_CMD, blk.CMD_READ)
    case.read(blk.MEM_DATA[2])
    case.read(blk.MEM_STATUS)
    case.flip(0, 63, 100)
    case.write(blk.MEM_ADDR, 0x0000003F)
    case.write(blk.MEM_CMD, blk.CMD_READ)
    case.read(blk.MEM_DATA[3])
    case.read(blk.MEM_STATUS)
    case.comment("double flip: uncorrectable on an APB read, not logged")
    case.flip(0, 63, 100)
    case.flip(0, 63, 136)
    case.flip(0, 63, 5)
    case.write(blk.MEM_CMD, blk.CMD_READ)
    case.read(blk.MEM_STATUS)
    case.read(blk.ECC_LOG)
    case.read(blk.ECC_CORRECTED)
    case.read(blk.ECC_UNCORRECTABLE)
    case.comment("rewriting the row repairs it, and a clean read clears MEM_STATUS")
    case.memory_write(0, 63, row)
    case.write(blk.MEM_CMD, blk.CMD_READ)
    case.read(blk.MEM_STATUS)
    case.read(blk.MEM_DATA[0])

    case.comment("IRQ_ENABLE")
    case.write(blk.IRQ_ENABLE, 0xFFFFFFFF)
    case.read(blk.IRQ_ENABLE, blk.IRQ_MASK)
    case.write(blk.IRQ_ENABLE, 0x00000000, strb=0x1)
    case.read(blk.IRQ_ENABLE)

    case.comment("a job, a length error and stray beats move the counters")
    code = setup(case, 0, "golay24", 0, 16)
    frames = random_frames(code, 3.0, 4, 101)
    case.send(frames[0], 0, 16, dec.STOP_BGWG)
    beats = golay_frame_beats(case, frames[1])
    beats[0][1] = 1
    case.queue(beats[:1])
    case.queue([[0, 0, 0], [0, 0, 0], [0, 1, 0]])
    case.sync()
    for addr in (blk.STATUS, blk.JOBS_ADMITTED, blk.RESULTS, blk.ERRORS, blk.BEATS_DISCARDED,
                 blk.IRQ_STATUS):
        case.read(addr)

    case.comment("corrected generator row during a job is logged")
    case.write(blk.SLOT_CTRL[0], 0)
    case.flip(0, 7, 41)
    case.write(blk.SLOT_CTRL[0], 1)
    case.send(frames[2], 0, 16, dec.STOP_OFF)
    case.sync()
    for addr in (blk.ECC_LOG, blk.ECC_CORRECTED, blk.ECC_UNCORRECTABLE, blk.IRQ_STATUS):
        case.read(addr)

    case.comment("W1C and write-to-clear")
    case.write(blk.ECC_LOG, 0x7FFFFFFF)
    case.read(blk.ECC_LOG)
    case.write(blk.ECC_LOG, 0x80000000)
    case.read(blk.ECC_LOG, 0x80000000)
    case.write(blk.IRQ_STATUS, 0x00000000)
    case.read(blk.IRQ_STATUS)
    case.write(blk.IRQ_STATUS, blk.IRQ_RESULT | blk.IRQ_JOB_ERROR)
    case.read(blk.IRQ_STATUS)
    case.write(blk.IRQ_STATUS, 0xFFFFFFFF)
    case.read(blk.IRQ_STATUS)
    for addr in (blk.ECC_CORRECTED, blk.JOBS_ADMITTED, blk.RESULTS, blk.ERRORS, blk.BEATS_DISCARDED):
        case.write(addr, 0xFFFFFFFF, strb=0x0)
        case.read(addr)
        case.write(addr, 0x00000000, strb=0x8)
        case.read(addr)

    case.comment("abort with nothing in flight completes at once")
    case.write(blk.CONTROL, 1)
    case.wait(4)
    case.read(blk.STATUS)
    case.read(blk.IRQ_STATUS)
    case.read(blk.CONTROL)
    return case


# -----------------------------------------------------------------------------
# Memory errors
# -----------------------------------------------------------------------------
def find_certified(case, code, slot, budget, stop, wanted, seed):
    """First frame that the model certifies at pattern number wanted."""
    for soft in random_frames(code, 1.5, 3000, seed):
        job = dec.Job(word=dec.JobWord(slot, budget, stop, 0), params=case.block.slots[slot].params,
                      mag_bits=case.block.mag_bits, sat_limit=case.block.sat_limit, soft=list(soft))
        result, _ = dec.decode(job, case.block.memories)
        if result.certified_index == wanted:
            return soft
    raise RuntimeError(f"no frame certified at pattern {wanted}")


def ecc_status(case):
    case.sync()
    for addr in (blk.ECC_LOG, blk.ECC_CORRECTED, blk.ECC_UNCORRECTABLE):
        case.read(addr)
    case.read(blk.IRQ_STATUS, blk.IRQ_ECC_CORRECTED | blk.IRQ_ECC_UNCORRECTABLE)


def repair_row(case, slot, code, row):
    case.write(blk.SLOT_CTRL[slot], 0)
    case.read(blk.STATUS, 1 << (3 + slot))
    case.memory_write(slot, row, code.rows[row])
    case.write(blk.SLOT_CTRL[slot], 1)


def ecc_events():
    case = Case("ecc_events", "single and double bit flips in the generator and pattern memories", seed=111)
    golay = setup(case, 0, "golay24", 0, 128)
    bch = setup(case, 1, "bch15", 512, 128)
    frames = iter(random_frames(golay, 3.0, 400, 111))
    bch_frames = iter(random_frames(bch, 3.0, 20, 112))
    ecc_status(case)

    case.comment("slot 0 row 4, one data bit: corrected and logged")
    case.flip(0, 4, 77)
    case.send(next(frames), 0, 128, dec.STOP_OFF)
    ecc_status(case)
    case.comment("the flip stays, so the next job logs it again")
    case.send(next(frames), 0, 128, dec.STOP_BGWG)
    ecc_status(case)
    repair_row(case, 0, golay, 4)
    case.write(blk.ECC_CORRECTED, 0)
    case.write(blk.ECC_LOG, 1 << 31)

    case.comment("slot 0 row 9, check bit and parity bit: uncorrectable")
    case.flip(0, 9, 131)
    case.flip(0, 9, 136)
    case.send(next(frames), 0, 128, dec.STOP_OFF)
    ecc_status(case)
    case.comment("the other slot decodes without reset")
    case.send(next(bch_frames), 1, 128, dec.STOP_BGWG)
    case.send(next(bch_frames), 1, 128, dec.STOP_OFF)
    ecc_status(case)
    case.comment("the same slot fails again until the row is repaired")
    case.send(next(frames), 0, 128, dec.STOP_BGWG)
    ecc_status(case)
    repair_row(case, 0, golay, 9)
    case.send(next(frames), 0, 128, dec.STOP_BGWG)
    case.send(next(frames), 0, 128, dec.STOP_OFF)
    ecc_status(case)
    case.write(blk.ECC_UNCORRECTABLE, 0)
    case.write(blk.ECC_CORRECTED, 0)

    case.comment("slot 1 row 0, the overall parity bit alone")
    case.flip(1, 0, 136)
    case.send(next(bch_frames), 1, 128, dec.STOP_OFF)
    ecc_status(case)
    repair_row(case, 1, bch, 0)

    case.comment("pattern entries 5 and 6 corrected, entry 6 logged last")
    case.flip(dec.MEM_PATTERN, 1, 30 + 12)
    case.flip(dec.MEM_PATTERN, 1, 60 + 25)
    case.send(next(frames), 0, 128, dec.STOP_OFF)
    ecc_status(case)
    case.comment("budget 6 reads entry 6 in its group but stops before it")
    case.send(next(frames), 0, 6, dec.STOP_OFF)
    ecc_status(case)

    case.comment("certified at pattern 5: entry 5 logged, entry 6 dropped")
    soft = find_certified(case, golay, 0, 128, dec.STOP_BGWG, 5, 113)
    case.send(soft, 0, 128, dec.STOP_BGWG)
    ecc_status(case)
    case.comment("certified at pattern 4: both dropped")
    soft = find_certified(case, golay, 0, 128, dec.STOP_BGWG, 4, 114)
    case.send(soft, 0, 128, dec.STOP_BGWG)
    ecc_status(case)
    case.memory_write(dec.MEM_PATTERN, 1, sum(mask << (32 * lane) for lane, mask in
                                              enumerate(patterns.read_table("golay24")[4:8])))

    case.comment("entry 4 corrected and entry 6 uncorrectable: stop off ends in a pattern-memory error")
    case.flip(dec.MEM_PATTERN, 1, 3)
    case.flip(dec.MEM_PATTERN, 1, 60 + 0)
    case.flip(dec.MEM_PATTERN, 1, 60 + 1)
    case.send(next(frames), 0, 128, dec.STOP_OFF)
    ecc_status(case)
    case.comment("certified at pattern 5, just before entry 6: decoded, entry 6 not logged")
    soft = find_certified(case, golay, 0, 128, dec.STOP_BGWG, 5, 116)
    case.send(soft, 0, 128, dec.STOP_BGWG)
    ecc_status(case)
    case.comment("certified at pattern 2: nothing logged")
    soft = find_certified(case, golay, 0, 128, dec.STOP_BGWG, 2, 115)
    case.send(soft, 0, 128, dec.STOP_BGWG)
    ecc_status(case)
    case.comment("budget 6 stops before entry 6")
    case.send(next(frames), 0, 6, dec.STOP_OFF)
    ecc_status(case)
    case.comment("a length error still loads the rows, with the flip in row 3 logged")
    case.flip(0, 3, 0)
    beats = golay_frame_beats(case, next(frames))
    beats[1][1] = 1
    case.queue(beats[:2])
    ecc_status(case)
    case.comment("a configuration error loads nothing")
    case.queue(golay_frame_beats(case, next(frames), stop=dec.STOP_RESERVED))
    ecc_status(case)
    return case


# -----------------------------------------------------------------------------
# Abort and reset
# -----------------------------------------------------------------------------
def abort_backpressure():
    case = Case("abort_backpressure", "abort with jobs in flight and the result stream stalled", seed=121)
    code = setup(case, 0, "golay24", 0, 1024)
    frames = iter(random_frames(code, 2.0, 40, 121))
    case.plusargs = "+sink_stall=90"

    for round_index, delay in enumerate((40, 300, 900)):
        case.comment(f"six long jobs, abort after {delay} cycles")
        first = len(case.block.results)
        for _ in range(6):
            case.send(next(frames), 0, 1024, dec.STOP_OFF)
        case.wait(delay)
        case.write(blk.CONTROL, 1)
        if round_index == 1:
            case.comment("a second abort while one is pending changes nothing")
            case.write(blk.CONTROL, 1)
        case.may_abort(first)
        case.sync()
        case.read(blk.STATUS)
        case.read(blk.IRQ_STATUS, blk.IRQ_ABORT_DONE)
        case.write(blk.IRQ_STATUS, blk.IRQ_ABORT_DONE)

        case.comment("jobs after the abort decode")
        for _ in range(2):
            case.send(next(frames), 0, 128, dec.STOP_BGWG)
        case.sync()
    return case


def reset_traffic():
    case = Case("reset_traffic", "reset in mid-frame and mid-result, then decoding resumes", seed=131)
    code = codes.golay24()
    frames = iter(random_frames(code, 2.0, 40, 131))

    def configure():
        case.read(blk.ID)
        case.read(blk.SLOT_CTRL[0])
        case.write(blk.SLOT_GEOM[0], blk.geom_word(code.n, code.k, code.d))
        case.write(blk.SLOT_BASE[0], 0)
        case.write(blk.SLOT_CTRL[0], 1)

    setup(case, 0, "golay24", 0, 1024)
    for delay in (3, 30, 200, 700):
        case.comment(f"four frames, reset after {delay} cycles")
        for index in range(4):
            case.send(next(frames), 0, (128, 1024)[index % 2], dec.STOP_OFF)
        case.wait(delay)
        case.reset(4)
        case.comment("first access after reset; memories survive, slots come back disabled")
        configure()
        case.comment("stray beats are discarded until a start of frame")
        case.queue([[0x0101010101010101, 0, 0], [0x0202020202020202, 1, 0]])
        for index in range(3):
            case.send(next(frames), 0, 128, (dec.STOP_OFF, dec.STOP_BGWG)[index % 2])
        case.sync()
        case.read(blk.BEATS_DISCARDED)
        case.read(blk.JOBS_ADMITTED)
    return case


# -----------------------------------------------------------------------------
# Corners and larger codes
# -----------------------------------------------------------------------------
def golay_corners():
    case = Case("golay_corners", "equal and zero magnitudes, dependent columns, budget 1", seed=141)
    code = setup(case, 0, "golay24", 0, 128)
    book = codes.codebook(code)

    case.comment("every magnitude equal")
    for value in (17, -17, 31, 1):
        for stop in (dec.STOP_OFF, dec.STOP_BGWG, dec.STOP_GMD):
            case.send([value] * 24, 0, 128, stop)
    word = code.encode(0x5A3)
    case.send([-9 if (word >> p) & 1 else 9 for p in range(24)], 0, 128, dec.STOP_BGWG)

    case.comment("zero magnitudes")
    case.send([0] * 24, 0, 128, dec.STOP_OFF)
    case.send([0] * 24, 0, 128, dec.STOP_BGWG)
    mixed = [0 if p % 3 == 0 else (12 if p % 2 else -12) for p in range(24)]
    for stop in (dec.STOP_OFF, dec.STOP_BGWG, dec.STOP_GMD):
        case.send(mixed, 0, 128, stop)

    # The positions of a weight-8 codeword are eight dependent columns of a
    # self-dual code, so ranking them first defers the eighth. Two octads that
    # share four positions give a run of deferrals among the first ranks.
    octads = [row for row in book if row.sum() == 8]
    first = octads[0]
    second = next(row for row in octads if (row & first).sum() == 4)
    rng = np.random.default_rng(141)
    for variant in range(6):
        strong = [p for p in range(24) if first[p]] + [p for p in range(24) if second[p] and not first[p]]
        soft = [int(rng.integers(-8, 9)) for _ in range(24)]
        for rank_index, p in enumerate(strong):
            soft[p] = (30 - rank_index) * (1 if rng.integers(0, 2) else -1)
        result = case.send(soft, 0, 128, (dec.STOP_OFF, dec.STOP_BGWG, dec.STOP_GMD)[variant % 3],
                           note="two octads ranked first")
        assert result is not None

    case.comment("budget of one pattern")
    for ebno, soft in sweep_frames(code, 15, 142):
        case.send(soft, 0, 1, (dec.STOP_OFF, dec.STOP_BGWG, dec.STOP_GMD)[int(ebno) % 3])
    case.sync()
    return case


def codeword_frame(word, magnitudes):
    return [-m if (word >> p) & 1 else m for p, m in enumerate(magnitudes)]


def repetition128(d):
    return codes.Code(name="repetition", n=128, k=1, d=d, matrix=np.ones((1, 128), dtype=np.int64))


def gmd_scale():
    case = Case("gmd_scale", "GMD against the largest magnitude of the frame", seed=171)
    golay = setup(case, 0, "golay24", 0, 128)
    book = codes.codebook(golay)
    word = golay.encode(0x5A3)

    case.comment("a codeword at equal magnitudes, certified at pattern 0")
    for level in (1, 2, 10, 20, 30, 31):
        case.send(codeword_frame(word, [level] * 24), 0, 128, dec.STOP_GMD)
    case.comment("one symbol at full scale among magnitudes of 10")
    soft = codeword_frame(word, [10] * 24)
    soft[5] = 31 if soft[5] > 0 else -31
    case.send(soft, 0, 128, dec.STOP_GMD)
    case.comment("every magnitude zero")
    case.send([0] * 24, 0, 128, dec.STOP_GMD)
    case.send([0] * 24, 0, 1, dec.STOP_GMD)

    # Four equal sign errors on an octad tie two codewords and meet the bound
    # exactly, so only up to three certify
    octad = next(codes.bits_to_int(row) for row in book if row.sum() == 8)
    positions = [p for p in range(24) if (octad >> p) & 1]
    case.comment("one to four sign errors of magnitude 7 on an octad, all magnitudes 7")
    for errors in range(1, 5):
        soft = [7] * 24
        for p in positions[:errors]:
            soft[p] = -7
        case.send(soft, 0, 128, dec.STOP_GMD)

    # Random frames whose largest magnitude is below full scale and that the
    # frame's own scale certifies where 31 would not
    case.comment("random frames certified only on their own scale")
    found = 0
    for ebno in (5, 6, 7, 8):
        for soft in random_frames(golay, float(ebno), 400, 1710 + ebno):
            symbols = dec.split(soft, golay.n)
            if symbols.mag_max >= dec.MAG_MAX:
                continue
            job = dec.Job(word=dec.JobWord(0, 128, dec.STOP_GMD, 0), params=case.block.slots[0].params,
                          mag_bits=5, sat_limit=255, soft=list(soft))
            result, _ = dec.decode(job, case.block.memories)
            full_scale = dec.MAG_MAX * (golay.n - golay.d) < symbols.mag_sum - 2 * result.metric
            if result.stop_fired and not full_scale and found < 12:
                found += 1
                case.send(soft, 0, (128, 24, 1)[found % 3], dec.STOP_GMD,
                          note=f"A = {symbols.mag_max}, certified at {result.certified_index}")
    case.sync()

    # A repetition code over 128 positions with one positive symbol ranked
    # first: the base codeword is all zeros against 127 negative symbols, so
    # M - 2 * lambda is negative, and at d = 1 the sum A * (n - d) + 2 * lambda
    # needs 14 bits
    case.load_patterns(128, [0, 1])
    rng = np.random.default_rng(172)
    for d in (128, 1):
        if d == 1:
            case.sync()
            case.write(blk.SLOT_CTRL[1], 0)
            case.write(blk.SLOT_GEOM[1], blk.geom_word(128, 1, d))
            case.write(blk.SLOT_CTRL[1], 1)
        else:
            case.load_slot(1, repetition128(d), 128)
        case.comment(f"(128,1) repetition code with d = {d}")
        frames = [[31] + [-31] * 127, [30] + [-30] * 127, [-31] * 128, [31] * 128]
        for _ in range(4):
            levels = rng.integers(16, 31, size=128)
            signs = np.where(rng.random(128) < 0.8, -1, 1)
            soft = [int(level * sign) for level, sign in zip(levels, signs)]
            soft[int(rng.integers(0, 128))] = 31
            frames.append(soft)
        for soft in frames:
            for budget in (1, 2):
                case.send(soft, 1, budget, dec.STOP_GMD)
    case.sync()
    case.read(blk.RESULTS)
    return case


def larger_code(name, code_name, count, budget, seed):
    code = codes.get(code_name)
    case = Case(name, f"{code.name} ({code.n},{code.k},{code.d}), budget {budget}, 1 to 5 dB", seed=seed)
    setup(case, 0, code_name, 0, budget)
    stops = (dec.STOP_OFF, dec.STOP_BGWG, dec.STOP_GMD)
    for index, (ebno, soft) in enumerate(sweep_frames(code, count, seed)):
        case.send(soft, 0, budget, stops[index % 3])
    case.sync()
    return case


# -----------------------------------------------------------------------------
# Metric and stop boundary
# -----------------------------------------------------------------------------
def model_result(case, soft, slot, budget, stop):
    job = dec.Job(word=dec.JobWord(slot, budget, stop, 0), params=case.block.slots[slot].params,
                  mag_bits=case.block.mag_bits, sat_limit=case.block.sat_limit, soft=list(soft))
    return dec.decode(job, case.block.memories)[0]


def noisy_codewords(code, count, seed, low, high, errors, error_high=None):
    """Codewords at random magnitudes from low to high, with up to errors signs
    inverted, at magnitudes from 1 to error_high where it is given."""
    rng = np.random.default_rng(seed)
    messages = rng.integers(0, 2, size=(count, code.k))
    frames = []
    for word in code.encode_array(messages):
        levels = rng.integers(low, high + 1, size=code.n)
        soft = [-int(level) if bit else int(level) for bit, level in zip(word, levels)]
        for p in rng.choice(code.n, size=int(rng.integers(0, errors + 1)), replace=False):
            level = abs(soft[p]) if error_high is None else int(rng.integers(1, error_high + 1))
            soft[p] = level if soft[p] < 0 else -level
        frames.append(soft)
    return frames


def window_error_frames(code, masks, count, seed, low=27, high=31):
    """Codewords at high magnitudes with the signs inverted on the window
    positions that one mask selects, so that the candidate of that mask is the
    codeword itself. The masks are taken in turn."""
    rng = np.random.default_rng(seed)
    width = min(dec.WINDOW, code.k)
    for index in range(count):
        mask = masks[index % len(masks)]
        word = code.encode_array(rng.integers(0, 2, size=(1, code.k)))[0]
        levels = [int(level) for level in rng.integers(low, high + 1, size=code.n)]
        reduction = dec.reduce(code.rows, code.n, code.k, dec.rank(levels, 5))
        soft = [-level if bit else level for bit, level in zip(word, levels)]
        for j in range(width):
            if (mask >> j) & 1:
                p = reduction.pivot_cols[code.k - 1 - j]
                soft[p] = -soft[p]
        yield soft


def last_group_frames(case, sources, budgets, stop):
    """For each budget, a frame certified at its last pattern and, where the
    last group has more than one lane, one certified earlier in that group."""
    top = max(budgets)
    groups = [range(budget - 1 - (budget - 1) % 4, budget) for budget in budgets]
    found = {}
    for soft in sources:
        index = model_result(case, soft, 0, top, stop).certified_index
        if index >= 0:
            found.setdefault(index, soft)
        if all(group[-1] in found and (len(group) == 1 or any(i in found for i in group[:-1]))
               for group in groups):
            break

    # a frame certified at s certifies at s under every budget above s
    chosen = []
    for budget in budgets:
        last = budget - 1
        if last in found:
            chosen.append((budget, last, found[last]))
        earlier = [index for index in range(last - last % 4, last) if index in found]
        if earlier:
            chosen.append((budget, earlier[0], found[earlier[0]]))
    missing = sorted(budget - 1 for budget in budgets if budget - 1 not in found)
    if missing:
        case.notes.append(f"{STOP_LABELS[stop]}: no frame found certified at pattern "
                          + ", ".join(str(index) for index in missing))
    return chosen


def hold_round(case, jobs, stop, wait):
    """Send jobs back to back with the result sink held, then release it."""
    case.write(blk.JOBS_ADMITTED, 0)
    case.sink_hold()
    for index, (soft, budget) in enumerate(jobs):
        case.send(soft, index % 2, budget, stop)
    case.wait(wait)
    case.comment("two results in the FIFO, the third job waits for a place, the next first beat is held")
    case.expect_status(0x1)
    case.expect_register(blk.JOBS_ADMITTED, 3)
    case.sink_release()
    case.sync()
    case.read(blk.JOBS_ADMITTED)


def halt_last_beat():
    case = Case("halt_last_beat", "certified at the last pattern of a job, result FIFO full", seed=181)
    ebch = setup(case, 0, "ebch128", 0, 4)
    case.load_slot(1, ebch, 512)
    case.load_patterns(512, patterns.read_table("ebch128")[:4])
    case.plusargs = "+src_gap=0"

    # GMD does not certify channel frames of 128 symbols at 8 to 12 dB, because
    # the quantizer puts the largest magnitude near 31, so three of every four
    # GMD frames are strong codewords with a few sign errors.
    bgwg_frames = [soft for ebno in range(8, 13) for soft in random_frames(ebch, float(ebno), 8, 1810 + ebno)]
    strong = noisy_codewords(ebch, 30, 1820, 24, 31, 3, error_high=6)
    weak = [soft for ebno in range(8, 13) for soft in random_frames(ebch, float(ebno), 2, 1830 + ebno)]
    gmd_frames = [strong[i - i // 4] if i % 4 != 3 else weak[i // 4] for i in range(40)]

    for stop, frames in ((dec.STOP_BGWG, bgwg_frames), (dec.STOP_GMD, gmd_frames)):
        certified = sum(model_result(case, soft, 0, 1, stop).stop_fired for soft in frames)
        case.comment(f"(128,64), budget 1, {STOP_LABELS[stop]}, slots alternating: "
                     f"{certified} of {len(frames)} certified at pattern 0")
        for index, soft in enumerate(frames[:28]):
            case.send(soft, index % 2, 1, stop)
        case.sync()
        case.comment("six more with the result sink held until admission stops")
        hold_round(case, [(soft, 1) for soft in frames[28:34]], stop, 2000)
        hold_round(case, [(soft, 1) for soft in frames[34:40]], stop, 2000)

    case.comment("Golay in both slots, each with its own pattern entries")
    golay = codes.get("golay24")
    masks = patterns.read_table("golay24")[:16]
    for slot, base in ((0, 256), (1, 768)):
        case.write(blk.SLOT_CTRL[slot], 0)
        case.load_slot(slot, golay, base)
        case.load_patterns(base, masks)

    # Channel frames certify under BGWG at later patterns, though rarely at
    # the deeper ones, and GMD almost only at pattern 0. Frames with sign
    # errors on the window positions of one mask fill in what the search
    # misses.
    budgets = (1, 2, 3, 4, 5, 6, 8, 11, 16)
    directed = list(window_error_frames(golay, masks, 48, 1880))
    channel_frames = itertools.chain(
        (soft for seed in (1840, 1841, 1842) for soft in random_frames(golay, 1.0 + seed % 3, 1000, seed)),
        directed)
    gmd_sources = itertools.chain(noisy_codewords(golay, 1000, 1860, 8, 31, 3), directed)
    for stop, sources in ((dec.STOP_BGWG, channel_frames), (dec.STOP_GMD, gmd_sources)):
        chosen = last_group_frames(case, sources, budgets, stop)
        case.comment(f"Golay, {STOP_LABELS[stop]}, certified in the last group: "
                     + ", ".join(f"budget {budget} at {index}" for budget, index, _ in chosen))
        for index, (budget, at, soft) in enumerate(chosen):
            result = case.send(soft, index % 2, budget, stop)
            assert result.certified_index == at
        case.sync()
        case.comment("again with the result sink held until admission stops")
        for start in range(0, len(chosen) - 5, 6):
            hold_round(case, [(soft, budget) for budget, _, soft in chosen[start:start + 6]], stop, 800)
    case.read(blk.RESULTS)
    return case


def send_padded(case, soft, slot, budget, stop, pad):
    """Send a frame whose lane past n carries pad as its soft value."""
    word = dec.JobWord(slot=slot, budget=budget, stop=stop, tag=case.next_tag())
    beats = case.frame_beats(soft, word)
    beat, lane = divmod(len(soft), dec.SYMBOLS_PER_BEAT)
    byte = (pad & 0x3F) | (int(case.rng.integers(0, 4)) << 6)
    beats[beat][0] = (beats[beat][0] & ~(0xFF << (8 * lane))) | (byte << (8 * lane))
    before = len(case.block.results)
    case.queue(beats)
    return case.block.results[before]


def gmd_pad_lane():
    case = Case("gmd_pad_lane", "GMD with a soft value in the lane past n", seed=191)
    bch = setup(case, 0, "bch15", 0, 16)
    hamming = setup(case, 1, "hamming74", 16, 16)
    pads = (31, -31, -32, 0)

    case.comment("(15,7,5) codewords at magnitude 10 with zero to three sign errors")
    rng = np.random.default_rng(191)
    for errors in range(4):
        for pad in pads:
            word = bch.encode(int(rng.integers(0, 1 << bch.k)))
            soft = codeword_frame(word, [10] * bch.n)
            for p in rng.choice(bch.n, size=errors, replace=False):
                soft[p] = -soft[p]
            result = send_padded(case, soft, 0, 8, dec.STOP_GMD, pad)
            assert result.stop_fired or errors == 3

    case.comment("random (15,7,5) frames certified only on their own largest magnitude")
    found = 0
    for soft in random_frames(bch, 7.0, 2000, 1910):
        symbols = dec.split(soft, bch.n)
        result = model_result(case, soft, 0, 8, dec.STOP_GMD)
        full_scale = dec.MAG_MAX * (bch.n - bch.d) < symbols.mag_sum - 2 * result.metric
        if result.stop_fired and not full_scale:
            send_padded(case, soft, 0, 8, dec.STOP_GMD, pads[found % 4])
            found += 1
            if found == 16:
                break
    assert found == 16

    # All magnitudes are equal, so positions 0 to 6 form the MRB, and a frame
    # that inverts every parity bit of a codeword puts pattern 0 at
    # 8 x 31 = 248, where M - 2 lambda is negative.
    case.comment("every magnitude 31, pattern 0 differs on the eight positions outside the MRB")
    case.set_config(5, 15)
    for message, budget, pad in ((0x00, 1, 31), (0x5A, 1, -32), (0x33, 8, 0), (0x7F, 16, -31)):
        soft = codeword_frame(bch.encode(message) ^ 0x7F80, [31] * bch.n)
        result = send_padded(case, soft, 0, budget, dec.STOP_GMD, pad)
        assert result.best_index > 0 or (result.metric == 248 and not result.stop_fired)
        assert result.saturated == bch.n and result.outcome != dec.OUTCOME_SATURATED
    case.set_config(5, 0xFF)

    case.comment("Hamming (7,4) codewords at magnitude 10 in slot 1, pad at position 7")
    for index, pad in enumerate(pads * 2):
        soft = codeword_frame(hamming.encode(index + 3), [10] * hamming.n)
        send_padded(case, soft, 1, 4, dec.STOP_GMD, pad)
    case.sync()
    case.read(blk.RESULTS)
    return case


CASES = {
    "hamming74_smoke": hamming74_smoke,
    "golay_stop_off": lambda: stop_sweep("golay_stop_off", "golay24", dec.STOP_OFF, 21),
    "golay_bgwg": lambda: stop_sweep("golay_bgwg", "golay24", dec.STOP_BGWG, 22),
    "golay_gmd": lambda: stop_sweep("golay_gmd", "golay24", dec.STOP_GMD, 23),
    "bch15_stop_off": lambda: stop_sweep("bch15_stop_off", "bch15", dec.STOP_OFF, 24),
    "bch15_bgwg": lambda: stop_sweep("bch15_bgwg", "bch15", dec.STOP_BGWG, 25),
    "bch15_gmd": lambda: stop_sweep("bch15_gmd", "bch15", dec.STOP_GMD, 26),
    "golay_budgets": golay_budgets,
    "golay_mag_bits": golay_mag_bits,
    "golay_runner": golay_runner,
    "mixed_codes": mixed_codes,
    "saturation": saturation,
    "frame_errors": frame_errors,
    "sof_while_busy": sof_while_busy,
    "registers": registers,
    "ecc_events": ecc_events,
    "abort_backpressure": abort_backpressure,
    "reset_traffic": reset_traffic,
    "golay_corners": golay_corners,
    "gmd_scale": gmd_scale,
    "qr48": lambda: larger_code("qr48", "qr48", 40, 256, 151),
    "ebch128": lambda: larger_code("ebch128", "ebch128", 30, 1024, 161),
    "halt_last_beat": halt_last_beat,
    "gmd_pad_lane": gmd_pad_lane,
}


def main():
    parser = argparse.ArgumentParser(description="Write the top-level test cases.")
    parser.add_argument("cases", nargs="*", default=list(CASES))
    parser.add_argument("--out", default=str(CASE_DIR))
    args = parser.parse_args()
    for name in args.cases:
        case = CASES[name]()
        folder = case.save(args.out)
        print(f"{folder}: {len(case.block.results)} results")


if __name__ == "__main__":
    main()
