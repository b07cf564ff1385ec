#!/usr/bin/env python3
# =============================================================================
# cases.py : combining buffer top-level cases from the reference model
# =============================================================================

import argparse
import sys
from pathlib import Path

import numpy as np

if __package__ in (None, ""):
    sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
    __package__ = "model.comb"

from ..grand.cases import Case as GrandCase  # noqa: E402
from . import block as blk  # noqa: E402
from . import values  # noqa: E402

CASE_DIR = Path(__file__).resolve().parents[2] / "tests" / "cases" / "comb"
GENERATOR = "dv/model/comb/cases.py"
MASK32 = 0xFFFFFFFF

PROCS = blk.PROCS
PASS, STORE, COMBINE, FINAL = blk.PASS, blk.STORE, blk.COMBINE, blk.FINAL

# -----------------------------------------------------------------------------
# Testbench options
# -----------------------------------------------------------------------------
LATENCY_LIMIT = 6
SAME_PROCESS_LIMIT = 7
BACKPRESSURE = ("+src_gap=20", "+sink_stall=20")
EXACT_BACKPRESSURE = ("+src_gap=25", "+sink_stall=25")
STREAMING = ("+src_gap=0", "+sink_stall=0")


def latency_check():
    return f"+max_latency={LATENCY_LIMIT}"


def rate_check(idle):
    return f"+max_idle={idle}"


def same_process_check():
    return f"+max_same_process={SAME_PROCESS_LIMIT}"


# -----------------------------------------------------------------------------
# Case writer
# -----------------------------------------------------------------------------
class Case:
    def __init__(self, name, summary, seed, plusargs=()):
        self.name = name
        self.summary = summary
        self.block = blk.Block()
        self.rng = np.random.default_rng(seed)
        self.lines = []
        self.plusargs = list(plusargs)
        self.packets = 0
        self.since_reset = 0

    # APB lines as the ORBGRAND cases write them
    comment = GrandCase.comment
    write = GrandCase.write
    write_error = GrandCase.write_error
    read = GrandCase.read

    # testbench commands
    def sync(self):
        self.lines.append("S")
        self.block.sync()

    def delay(self, cycles):
        if cycles:
            self.lines.append(f"D {cycles:d}")

    def hold_ready(self, on):
        self.lines.append(f"T {int(on)}")

    def flip(self, bank, word, bit):
        self.block.flip(bank, word, bit)
        self.lines.append(f"F {bank:d} {word:02x} {bit:d}")

    def flip_beat(self, proc, index, bit):
        bank, word = blk.memory_location(proc, index)
        self.flip(bank, word, bit)

    def reset(self, cycles=2):
        self.block.assert_reset()
        self.lines.append(f"X {cycles:d}")
        self.since_reset = 0

    def reset_at_edge(self, packet, edge, cycles=3):
        """Reset a quarter cycle after an edge counted from a packet's admission.

        packet counts SOF beats from the last reset. The M lines ahead of the
        XE line give every write since the last sync point, so the words that
        may change across the reset.
        """
        for bank, word, value in self.block.writes:
            self.lines.append(f"M {bank:d} {word:02x} {value:09x}")
        self.block.assert_reset()
        self.lines.append(f"XE {packet:d} {edge:d} {cycles:d}")
        self.since_reset = 0

    def irq_level(self):
        # the case format has no command that checks irq
        self.comment(f"irq {self.block.irq} from here")

    def release(self, proc=None):
        """Release one process, or all of them when proc is None."""
        self.write(blk.RELEASE, blk.RELEASE_ALL if proc is None else proc)

    def write_table(self, thresholds, levels):
        self.comment(f"table T {list(thresholds)}, R {list(levels)}")
        for addr, word in blk.table_words(thresholds, levels).items():
            if self.write(addr, word):
                raise ValueError("table write refused")

    def registers(self):
        """Every register whose value the traffic sets, after a sync point."""
        self.sync()
        for addr in blk.ENTRY:
            self.read(addr)
        self.read(blk.STATUS)
        for addr in blk.COUNTERS:
            self.read(addr)
        # PARITY_LOG fields with VALID clear are left unchecked
        log = self.block.parity_log
        self.read(blk.PARITY_LOG, MASK32 if log == 0 or log & blk.PARITY_LOG_VALID else blk.PARITY_LOG_VALID)
        self.read(blk.IRQ_STATUS)
        self.read(blk.IRQ_ENABLE)
        for addr in blk.TABLE:
            self.read(addr)

    # stream
    def soft(self, beats):
        return self.rng.integers(-32, 32, size=(beats, blk.LANES))

    def lane_bytes(self, lane_values):
        """Lane bytes with random bits [7:6], which the arithmetic ignores."""
        high = self.rng.integers(0, 4, size=blk.LANES)
        return blk.pack_bytes((np.asarray(lane_values) & 0x3F) | (high << 6))

    def down_word(self):
        return int(self.rng.integers(0, 1 << blk.DOWN_BITS))

    def follow_tuser(self):
        """tuser of a beat other than SOF, block fields random."""
        return int(self.rng.integers(0, 1 << 34)) << 1

    def beat(self, tuser, tdata, tlast):
        self.lines.append(f"B {tuser:09x} {tdata:016x} {int(tlast):d}")
        self.block.beat(tuser, tdata, tlast)

    def send(self, proc, op, nb, shift=0, lanes=None, count=None, last=True, gaps=None):
        """Send beats 0 to count - 1 of a frame whose SOF gives NB = nb.

        TLAST is set on the last beat sent when last is true. gaps maps a beat
        number to the idle cycles placed before it.
        """
        count = nb if count is None else count
        lanes = self.soft(count) if lanes is None else np.asarray(lanes)
        job = blk.Job(proc, op, shift, nb)
        gaps = gaps or {}
        for index in range(count):
            self.delay(gaps.get(index, 0))
            tuser = blk.make_tuser(job, self.down_word()) if index == 0 else self.follow_tuser()
            self.beat(tuser, self.lane_bytes(lanes[index]), last and index == count - 1)
        self.packets += 1
        self.since_reset += 1
        return lanes

    def follow(self, count, last=True, lanes=None):
        """Beats without SOF: the rest of an open frame, or beats outside any frame."""
        lanes = self.soft(count) if lanes is None else np.asarray(lanes)
        for index in range(count):
            self.beat(self.follow_tuser(), self.lane_bytes(lanes[index]), last and index == count - 1)

    # output
    def save(self, directory=CASE_DIR):
        folder = Path(directory) / self.name
        folder.mkdir(parents=True, exist_ok=True)
        header = [f"# {self.name} : {self.summary}", f"# Generated by {GENERATOR}, do not edit."]
        expect = self.block.expect_lines()

        # the written stim must give the same expectation on a fresh model
        if blk.replay(self.lines).expect_lines() != expect:
            raise RuntimeError(f"{self.name}: stim lines and model disagree")

        (folder / "stim.txt").write_text("\n".join(header + self.lines) + "\n")
        (folder / "expect.txt").write_text("\n".join(header + expect) + "\n")
        plusargs = folder / "plusargs.txt"
        if self.plusargs:
            plusargs.write_text("\n".join(header + self.plusargs) + "\n")
        elif plusargs.exists():
            plusargs.unlink()
        return folder

    def summary_line(self):
        beats = sum(line.startswith("B ") for line in self.lines)
        counters = self.block.counters
        return (
            f"{self.name}: {beats} beats, {self.packets} packets; counters at the end: "
            f"{counters[blk.PACKETS]} committed, {counters[blk.COMBINED]} combined, "
            f"{counters[blk.FRAME_EVENTS]} frame, {counters[blk.PARITY_EVENTS]} parity"
        )


def finish(case):
    case.registers()
    return case


# -----------------------------------------------------------------------------
# Directed cases
# -----------------------------------------------------------------------------
def smoke():
    case = Case("smoke", "STORE, COMBINE and FINAL of one packet on process 3", seed=11)
    case.send(3, STORE, 4)
    case.send(3, COMBINE, 4, shift=1)
    case.send(3, FINAL, 4, shift=1)
    return finish(case)


def no_copy_mismatch():
    case = Case("no_copy_mismatch", "COMBINE and FINAL on invalid and mismatched entries right after reset",
                seed=21, plusargs=BACKPRESSURE)
    case.comment("no copy: nothing may be read from the power-up contents")
    case.send(0, COMBINE, 8)
    case.send(1, FINAL, 32)
    case.send(2, COMBINE, 32, shift=2)
    case.send(0, COMBINE, 8, shift=1)
    case.registers()

    case.comment("mismatch: a longer packet must not read past the stored beats")
    case.send(4, STORE, 2)
    case.send(4, COMBINE, 32)
    case.send(5, STORE, 1)
    case.send(5, FINAL, 31)
    case.send(4, FINAL, 5)
    case.send(4, FINAL, 32)
    case.send(6, STORE, 7)
    case.send(6, COMBINE, 6)
    case.send(6, COMBINE, 6, shift=3)
    case.registers()

    case.comment("every process without a copy")
    for proc in range(PROCS):
        op = COMBINE if proc % 2 else FINAL
        case.send(proc, op, int(case.rng.integers(1, 33)), shift=proc % 4)
    return finish(case)


def interlock():
    case = Case("interlock", "COMBINE behind a packet of its own process and behind a STORE of another",
                seed=31, plusargs=("+src_gap=0", "+sink_stall=30"))
    for ready in (1, 0):
        case.hold_ready(ready)
        base = 8 * (1 - ready)
        case.comment("own process, back to back")
        case.send(base + 0, STORE, 3)
        case.send(base + 0, COMBINE, 3, shift=1)
        case.send(base + 0, COMBINE, 3, shift=1)
        case.send(base + 0, FINAL, 3, shift=2)
        case.send(base + 1, STORE, 1)
        for _ in range(4):
            case.send(base + 1, COMBINE, 1)
        case.send(base + 1, FINAL, 1)

        case.comment("other process behind a STORE")
        case.send(base + 2, STORE, 2)
        case.send(base + 3, STORE, 2)
        case.send(base + 2, COMBINE, 2)
        case.send(base + 3, COMBINE, 2)
        case.send(base + 4, STORE, 4)
        case.send(base + 2, FINAL, 2)

        case.comment("behind a PASS and a FINAL of its own process")
        case.send(base + 4, PASS, 2)
        case.send(base + 4, COMBINE, 4)
        case.send(base + 4, FINAL, 4)
        case.send(base + 4, COMBINE, 4)
        case.sync()
    return finish(case)


def release():
    case = Case("release", "releases with and without a packet in flight, of one process and of all",
                seed=41, plusargs=BACKPRESSURE)
    rng = case.rng

    case.comment("release that meets its packet in flight")
    case.send(1, STORE, 4)
    case.send(1, COMBINE, 4)
    lanes = case.soft(4)
    case.send(1, COMBINE, 4, lanes=lanes[:2], count=2, last=False)
    case.sync()
    case.release(1)
    case.read(blk.ENTRY[1])
    case.read(blk.STATUS)
    case.follow(2, lanes=lanes[2:])
    case.sync()
    case.read(blk.ENTRY[1])
    case.read(blk.STATUS)
    case.send(1, FINAL, 4)

    case.comment("release with nothing in flight")
    case.send(2, STORE, 3)
    case.sync()
    case.release(2)
    case.read(blk.ENTRY[2])
    case.send(2, COMBINE, 3)
    case.send(2, COMBINE, 3)

    case.comment("release of another process than the one in flight")
    case.send(5, STORE, 2)
    case.send(6, STORE, 6, count=3, last=False)
    case.sync()
    case.release(5)
    case.read(blk.ENTRY[5])
    case.read(blk.ENTRY[6])
    case.follow(3)
    case.sync()
    case.read(blk.ENTRY[6])

    case.comment("release of all, with and without a packet in flight")
    for proc in range(8, 12):
        case.send(proc, STORE, int(rng.integers(1, 9)))
    case.sync()
    case.read(blk.STATUS)
    case.release()
    case.read(blk.STATUS)
    for proc in range(8, 12):
        case.send(proc, STORE, 2)
    case.send(12, PASS, 5, count=1, last=False)
    case.sync()
    case.release()
    case.read(blk.STATUS)
    case.follow(4)
    case.sync()
    case.read(blk.STATUS)

    case.comment("STORE in flight while the entry holds an older copy")
    case.send(3, STORE, 2)
    case.send(3, COMBINE, 2)
    case.send(3, STORE, 5, count=3, last=False)
    case.sync()
    case.release(3)
    case.read(blk.ENTRY[3])
    case.read(blk.STATUS)
    case.follow(2)
    case.sync()
    case.read(blk.ENTRY[3])
    case.send(3, COMBINE, 5)
    case.send(3, COMBINE, 5)
    case.send(3, FINAL, 5)

    case.comment("a packet admitted after the release commits normally")
    case.send(7, STORE, 4, count=2, last=False)
    case.sync()
    case.release(7)
    case.follow(2)
    case.send(7, STORE, 4)
    case.sync()
    case.read(blk.ENTRY[7])
    case.send(7, FINAL, 4)
    return finish(case)


def table():
    case = Case("table", "table writes refused while in use, accepted when idle, and a non-monotonic table",
                seed=51, plusargs=BACKPRESSURE)
    rng = case.rng

    case.comment("refused while an entry is valid")
    case.send(0, STORE, 2)
    case.sync()
    case.write_error(blk.QTHRESH0, 0x01010101)
    case.write_error(blk.QLEVEL1, 0)
    for addr in blk.TABLE:
        case.read(addr)

    case.comment("refused while a packet waits for its next beat")
    case.release(0)
    case.send(1, STORE, 3, count=2, last=False)
    case.sync()
    case.read(blk.STATUS)
    case.write_error(blk.QTHRESH1, 0x00010101)
    case.follow(1)
    case.sync()
    case.write_error(blk.QLEVEL0, 0)
    case.release(1)
    case.send(2, PASS, 4, count=1, last=False)
    case.sync()
    case.write_error(blk.QLEVEL1, 0)
    case.follow(3)
    case.sync()

    case.comment("accepted when idle, then used")
    thresholds = (2, 5, 9, 14, 20, 27, 40)
    levels = (0, 3, 7, 11, 17, 23, 33, 50)
    case.write_table(thresholds, levels)
    for addr in blk.TABLE:
        case.read(addr)
    edges = [value for threshold in thresholds for value in (threshold - 1, threshold)]
    edges = [value for value in edges if value <= 31]
    lanes = np.array(edges + [-value for value in edges] + [31, -32])
    lanes = np.resize(lanes, (4, 8))
    case.send(3, STORE, 4, lanes=lanes)
    case.send(3, FINAL, 4, shift=0, lanes=np.zeros((4, 8), dtype=int))
    for proc in range(4, 8):
        case.send(proc, STORE, 6)
        case.send(proc, COMBINE, 6, shift=1)
    for proc in range(4, 8):
        case.send(proc, FINAL, 6, shift=1)

    case.comment("partial strobes while idle, then every bit 7")
    case.sync()
    case.write(blk.QTHRESH0, 0x21000000, strb=0x8)
    case.write(blk.QLEVEL1, 0x00440000, strb=0x4)
    case.read(blk.QTHRESH0)
    case.read(blk.QLEVEL1)
    for addr in blk.TABLE:
        case.write(addr, 0x80808080 | case.block.table_words()[addr])
        case.read(addr)

    case.comment("non-monotonic table")
    case.write_table((40, 5, 90, 10, 0, 127, 20), (100, 3, 50, 7, 0, 9, 1, 127))
    every_value = np.arange(-32, 32).reshape(8, 8)
    case.send(9, STORE, 8, lanes=every_value)
    case.send(9, FINAL, 8, shift=0, lanes=np.zeros((8, 8), dtype=int))
    for _ in range(6):
        proc = int(rng.integers(10, 16))
        case.send(proc, STORE, 3, shift=int(rng.integers(0, 4)))
        case.send(proc, COMBINE, 3, shift=int(rng.integers(0, 4)))
        case.send(proc, FINAL, 3, shift=int(rng.integers(0, 4)))
    return finish(case)


def edge_pairs(block, targets):
    """(stored, value) pairs whose STORE then COMBINE sum is each target."""
    pairs = []
    stored = np.arange(-31, 32)
    value = np.arange(-32, 32)
    codes = values.compress(stored, block.thresholds)
    restored = values.decompress(codes, block.levels)
    totals = values.combine(restored[:, None], value[None, :])
    for target in targets:
        found = np.argwhere(totals == target)
        if len(found):
            row, column = found[0]
            pairs.append((int(stored[row]), int(value[column])))
    return pairs


def values_case():
    case = Case("values", "SHIFT 0 to 3, v = -32, sums clipped at 127 and every threshold edge", seed=61,
                plusargs=BACKPRESSURE)
    every_value = np.arange(-32, 32).reshape(8, 8)
    zeros = np.zeros((8, 8), dtype=int)

    case.comment("every input value at each SHIFT, then the stored codes at SHIFT 2")
    for shift in range(4):
        case.send(shift, STORE, 8, shift=shift, lanes=every_value)
    for shift in range(4):
        case.send(shift, FINAL, 8, shift=2, lanes=zeros)

    case.comment("both sides of every threshold, reached by STORE then COMBINE")
    targets = []
    for threshold in case.block.thresholds:
        targets += [threshold - 1, threshold, -threshold + 1, -threshold]
    pairs = edge_pairs(case.block, [target for target in targets if abs(target) <= 62])
    stored = np.resize([pair[0] for pair in pairs], (4, 8))
    combined = np.resize([pair[1] for pair in pairs], (4, 8))
    case.send(4, STORE, 4, lanes=stored)
    case.send(4, COMBINE, 4, shift=0, lanes=combined)
    case.send(4, FINAL, 4, shift=2, lanes=zeros[:4])

    case.comment("largest sums of the table at each SHIFT")
    for shift in range(4):
        case.send(5 + shift, STORE, 1, lanes=[[31, -31, 31, -32, 30, -30, 24, -24]])
        case.send(5 + shift, COMBINE, 1, lanes=[[31, -32, 31, -31, 31, -32, 31, -32]])
        case.send(5 + shift, COMBINE, 1, shift=shift, lanes=[[31, -32, 0, 0, 31, -31, 1, -1]])

    case.comment("wide levels to reach the clip at 127")
    case.sync()
    case.release()
    case.write_table((1, 2, 4, 8, 16, 32, 64), (0, 10, 20, 40, 60, 80, 100, 127))
    for shift in range(4):
        proc = 10 + shift
        for op, lanes in (
            (STORE, [[31, -31, 31, -31, 20, -20, 8, -8], [31, -32, 16, -16, 4, -4, 1, -1]]),
            (COMBINE, [[31, -32, 0, 0, 27, -27, 28, -28], [31, -32, 20, -20, 0, 0, 0, 0]]),
            (COMBINE, [[31, -32, 27, -27, 28, -28, 0, 1], [31, -31, 0, 0, 0, 0, 0, 0]]),
            (FINAL, [[0, 0, 31, -32, -32, 31, 0, 0], [-1, 1, 0, 0, 0, 0, 0, 0]]),
        ):
            case.send(proc, op, 2, shift=0 if op == STORE else shift, lanes=lanes)

    case.comment("default table again")
    case.sync()
    case.release()
    case.write_table(values.DEFAULT_THRESHOLDS, values.DEFAULT_LEVELS)
    case.send(0, STORE, 8, lanes=every_value)
    case.send(0, COMBINE, 8, shift=1, lanes=every_value)
    case.send(0, FINAL, 8, shift=3, lanes=every_value[::-1])
    return finish(case)


def lengths():
    case = Case("lengths", "NB of 1, odd and 32 on all 16 processes, and COPIES held at 15", seed=71,
                plusargs=BACKPRESSURE)
    case.comment("NB = 1")
    for proc in (0, 15):
        case.send(proc, STORE, 1)
        case.send(proc, COMBINE, 1)
        case.send(proc, FINAL, 1)

    case.comment("odd NB")
    for proc, nb in ((1, 3), (2, 5), (3, 7), (4, 31)):
        case.send(proc, STORE, nb)
        case.send(proc, COMBINE, nb, shift=1)
    for proc, nb in ((1, 3), (2, 5), (3, 7), (4, 31)):
        case.send(proc, FINAL, nb, shift=1)

    case.comment("NB = 32 on every process")
    for op, shift in ((STORE, 0), (COMBINE, 1), (FINAL, 1)):
        for proc in range(PROCS):
            case.send(proc, op, 32, shift=shift)
    case.registers()

    case.comment("COPIES held at 15")
    case.send(5, STORE, 2)
    for count in range(2, 19):
        case.send(5, COMBINE, 2, shift=3)
        if count in (14, 15, 16, 18):
            case.sync()
            case.read(blk.ENTRY[5])
    case.send(5, FINAL, 2, shift=3)
    return finish(case)


def stored_round(case, procs, nbs, op=STORE):
    for proc, nb in zip(procs, nbs):
        case.send(proc, op, nb)


def phase():
    case = Case("phase", "odd-NB COMBINE streams with input gaps behind an NB = 1 packet, latency checked",
                seed=81, plusargs=STREAMING + (latency_check(),))
    rng = case.rng
    nbs = [1, 3, 5, 3, 1, 5, 3, 7, 1, 3, 5, 3, 1, 5, 3, 7]
    stored_round(case, range(PROCS), nbs)
    case.sync()
    case.hold_ready(1)
    for round_index in range(6):
        case.comment(f"round {round_index}: gaps of {round_index % 4} cycles")
        case.send(0, COMBINE, 1)
        for proc in range(1, PROCS):
            gap = int(rng.integers(0, 4)) if round_index >= 4 else round_index % 4
            gaps = {0: gap}
            if nbs[proc] > 1 and round_index % 2:
                gaps[int(rng.integers(1, nbs[proc]))] = int(rng.integers(1, 4))
            case.send(proc, COMBINE, nbs[proc], shift=int(rng.integers(0, 4)), gaps=gaps)
    case.sync()
    case.hold_ready(0)
    stored_round(case, range(PROCS), nbs, op=FINAL)
    return finish(case)


def phase_rate(name, nbs, idle, seed):
    kind = "even" if idle == 0 else "odd"
    case = Case(name, f"{kind}-NB COMBINE packets of distinct processes back to back, at most {idle} idle "
                "cycles a packet", seed=seed, plusargs=STREAMING + (rate_check(idle), latency_check()))
    stored_round(case, range(PROCS), nbs)
    case.sync()
    case.hold_ready(1)
    for _ in range(4):
        for proc in range(PROCS):
            case.send(proc, COMBINE, nbs[proc], shift=1)
    case.sync()
    case.hold_ready(0)
    stored_round(case, range(PROCS), nbs, op=FINAL)
    return finish(case)


def phase_rate_even():
    nbs = [2, 4, 6, 2, 8, 2, 4, 32, 2, 6, 4, 2, 10, 2, 16, 4]
    return phase_rate("phase_rate_even", nbs, 0, seed=82)


def phase_rate_odd():
    nbs = [1, 3, 5, 1, 7, 3, 1, 31, 3, 5, 1, 9, 1, 3, 15, 5]
    return phase_rate("phase_rate_odd", nbs, 1, seed=83)


def same_process():
    case = Case("same_process", "COMBINE packets each right behind one of their own process, back to back",
                seed=91, plusargs=STREAMING + (same_process_check(), latency_check()))
    chains = ((0, 1), (1, 2), (2, 3), (3, 4), (4, 8), (5, 32), (6, 5))
    case.hold_ready(1)
    for proc, nb in chains:
        case.comment(f"process {proc}, NB = {nb}")
        case.send(proc, STORE, nb)
        for _ in range(6):
            case.send(proc, COMBINE, nb, shift=2)
    case.sync()
    case.hold_ready(0)
    for proc, nb in chains:
        case.send(proc, FINAL, nb, shift=2)
    return finish(case)


def frames():
    case = Case("frames", "every frame error, beats outside a frame and after a packet, and PASS frames",
                seed=101, plusargs=BACKPRESSURE)
    case.comment("beats outside any frame after reset")
    case.follow(3, last=False)
    case.follow(1)

    case.comment("TLAST early on STORE, on COMBINE with a copy and on FINAL with a copy")
    case.send(0, STORE, 4, count=2)
    case.send(1, STORE, 4)
    case.send(1, COMBINE, 4, count=3)
    case.send(2, STORE, 3)
    case.send(2, FINAL, 3, count=1)
    case.send(3, STORE, 5, count=1)
    case.registers()

    case.comment("no TLAST on beat NB - 1, then more beats of the frame")
    case.send(4, STORE, 2, last=False)
    case.follow(3)
    case.send(5, STORE, 1, last=False)
    case.follow(1)
    case.send(6, STORE, 3)
    case.send(6, COMBINE, 3, last=False)
    case.follow(2, last=False)
    case.comment("the frame ends at the next SOF")
    case.send(7, STORE, 2)
    case.registers()

    case.comment("cut by a SOF of another packet")
    case.send(8, STORE, 6, count=3, last=False)
    case.send(9, STORE, 2)
    case.send(9, COMBINE, 2, count=1, last=False)
    case.send(10, STORE, 4)
    case.send(10, COMBINE, 4, count=2, last=False)
    case.send(10, STORE, 1)
    case.registers()

    case.comment("cut by a SOF of a COMBINE of its own process")
    case.send(11, STORE, 3)
    case.send(11, STORE, 3, count=2, last=False)
    case.send(11, COMBINE, 3)
    case.send(12, STORE, 2)
    case.send(12, PASS, 4, count=2, last=False)
    case.send(12, COMBINE, 2)
    case.send(12, COMBINE, 2, count=1, last=False)
    case.send(12, COMBINE, 2)
    case.registers()

    case.comment("beats after a packet's last beat and between frames")
    case.send(13, STORE, 2)
    case.follow(2)
    case.send(13, COMBINE, 2)
    case.follow(1, last=False)
    case.follow(1)

    case.comment("PASS frames, whole, long, early and cut")
    case.send(14, PASS, 3, shift=3)
    case.send(14, PASS, 1, last=False)
    case.follow(4)
    case.send(14, PASS, 8, count=5)
    case.send(14, PASS, 8, count=2, last=False)
    case.send(15, STORE, 1)
    case.send(15, PASS, 1)
    case.send(15, FINAL, 1)

    case.comment("SOF beat with TLAST and NB > 1, and two SOF beats in a row")
    case.send(0, STORE, 3, count=1)
    case.send(1, STORE, 2, count=1, last=False)
    case.send(1, STORE, 2, count=1, last=False)
    case.send(1, STORE, 2)
    case.send(1, FINAL, 2)
    return finish(case)


def faults():
    case = Case("faults", "flipped bits in each half of stored words, the parity log and the limit of parity",
                seed=111, plusargs=BACKPRESSURE)
    case.write(blk.IRQ_ENABLE, 0x1)

    case.comment("one flip in each half, in two words of one packet")
    case.send(6, STORE, 4)
    case.sync()
    case.flip_beat(6, 0, 3)
    case.flip_beat(6, 1, 17)
    case.send(6, COMBINE, 4)
    case.sync()
    case.read(blk.PARITY_LOG)
    case.read(blk.PARITY_EVENTS)
    case.read(blk.IRQ_STATUS)
    case.read(blk.ENTRY[6])

    case.comment("the words were rewritten, so the next packets are exact")
    case.send(6, COMBINE, 4)
    case.send(6, FINAL, 4)
    case.sync()
    case.read(blk.PARITY_EVENTS)

    case.comment("a second event while the log holds")
    case.send(7, STORE, 3)
    case.sync()
    case.flip_beat(7, 2, 30)
    case.send(7, FINAL, 3)
    case.sync()
    case.read(blk.PARITY_LOG)
    case.read(blk.PARITY_EVENTS)

    case.comment("clear the log, then both halves of one word fail")
    case.write(blk.PARITY_LOG, blk.PARITY_LOG_VALID, strb=0x7)
    case.read(blk.PARITY_LOG)
    case.write(blk.PARITY_LOG, blk.PARITY_LOG_VALID)
    case.read(blk.PARITY_LOG)
    case.write(blk.IRQ_STATUS, 0x1)
    case.read(blk.IRQ_STATUS)
    case.send(8, STORE, 6)
    case.sync()
    case.flip_beat(8, 5, 1)
    case.flip_beat(8, 5, 28)
    case.send(8, COMBINE, 6, shift=1)
    case.sync()
    case.read(blk.PARITY_LOG)
    case.read(blk.PARITY_EVENTS)
    case.read(blk.IRQ_STATUS)

    case.comment("parity bits themselves")
    case.write(blk.PARITY_LOG, blk.PARITY_LOG_VALID)
    case.send(9, STORE, 2)
    case.sync()
    case.flip_beat(9, 1, 33)
    case.flip_beat(9, 0, 32)
    case.send(9, COMBINE, 2)
    case.sync()
    case.read(blk.PARITY_LOG)

    case.comment("limit of parity: two flips in one half are not detected")
    case.send(10, STORE, 2)
    case.sync()
    case.flip_beat(10, 0, 4)
    case.flip_beat(10, 0, 9)
    case.flip_beat(10, 1, 16)
    case.flip_beat(10, 1, 31)
    case.send(10, FINAL, 2)
    case.sync()
    case.read(blk.PARITY_EVENTS)

    case.comment("flips in words that are not read")
    case.send(11, STORE, 2)
    case.sync()
    case.flip_beat(11, 2, 0)
    case.flip_beat(11, 3, 20)
    case.send(11, FINAL, 2)
    case.send(12, STORE, 2)
    case.sync()
    case.flip_beat(12, 0, 5)
    case.send(12, STORE, 2)
    case.send(12, FINAL, 2)
    case.sync()
    case.read(blk.PARITY_EVENTS)
    return finish(case)


def registers():
    case = Case("registers", "ID, unmapped addresses, access rules, strobes, interrupt and counter clears",
                seed=121)
    case.comment("ID, with PADDR[1:0] ignored")
    for addr in (0x000, 0x001, 0x002, 0x003):
        case.read(addr)

    case.comment("unmapped addresses")
    for addr in (0x00C, 0x028, 0x02C, 0x034, 0x038, 0x03C, 0x05C, 0x060, 0x07C, 0x0C0, 0x100, 0x800, 0xFFC):
        case.read(addr)
        case.write_error(addr, 0xFFFFFFFF)
    case.read(0x00F)

    case.comment("read-only registers ignore writes, RELEASE reads zero")
    case.send(2, STORE, 3)
    case.sync()
    for addr in (blk.ID, blk.STATUS, blk.ENTRY[2], blk.ENTRY[15]):
        case.write(addr, 0xFFFFFFFF)
        case.read(addr)
    case.read(blk.RELEASE)

    case.comment("RELEASE strobes")
    case.send(3, STORE, 1)
    case.send(4, STORE, 1)
    case.sync()
    case.write(blk.RELEASE, 2, strb=0xE)
    case.read(blk.STATUS)
    case.write(blk.RELEASE, blk.RELEASE_ALL | 3, strb=0x1)
    case.read(blk.STATUS)
    case.read(blk.ENTRY[3])
    case.write(blk.RELEASE, blk.RELEASE_ALL, strb=0x2)
    case.read(blk.STATUS)
    case.write(blk.RELEASE, blk.RELEASE_ALL | 2, strb=0x3)
    case.read(blk.STATUS)

    case.comment("table strobes")
    case.write(blk.QTHRESH0, 0x0B0A0908, strb=0x3)
    case.write(blk.QTHRESH1, 0xFF373635, strb=0xC)
    case.write(blk.QLEVEL0, 0x00000000, strb=0x0)
    case.write(blk.QLEVEL1, 0x7F7E7D7C, strb=0x9)
    for addr in blk.TABLE:
        case.read(addr)

    case.comment("events, IRQ_ENABLE and IRQ_STATUS")
    case.send(5, COMBINE, 2)
    case.send(5, FINAL, 3)
    case.send(6, STORE, 2, count=1)
    case.sync()
    case.read(blk.IRQ_STATUS)
    case.write(blk.IRQ_ENABLE, 0xFFFFFFFF, strb=0xE)
    case.read(blk.IRQ_ENABLE)
    case.write(blk.IRQ_ENABLE, 0xFFFFFFF4, strb=0x1)
    case.read(blk.IRQ_ENABLE)
    case.irq_level()
    case.write(blk.IRQ_STATUS, 0x8, strb=0x2)
    case.write(blk.IRQ_STATUS, 0x2)
    case.read(blk.IRQ_STATUS)
    case.write(blk.IRQ_STATUS, 0xFFFFFFF4)
    case.read(blk.IRQ_STATUS)
    case.irq_level()
    case.write(blk.IRQ_ENABLE, 0xF)
    case.read(blk.IRQ_ENABLE)
    case.irq_level()
    case.write(blk.IRQ_STATUS, 0xF)
    case.read(blk.IRQ_STATUS)
    case.irq_level()

    case.comment("counters are cleared by a write with any strobe")
    for addr in blk.COUNTERS:
        case.read(addr)
    for index, addr in enumerate(blk.COUNTERS):
        case.write(addr, 0, strb=0)
        case.read(addr)
        case.write(addr, 0xFFFFFFFF, strb=1 << (index % 4))
        case.read(addr)

    case.comment("STATUS with a packet in flight")
    case.send(7, STORE, 4, count=2, last=False)
    case.sync()
    case.read(blk.STATUS)
    case.follow(2)
    case.sync()
    case.read(blk.STATUS)
    return finish(case)


def reset():
    case = Case("reset", "reset in mid-traffic with an access and beats in its first cycle, and reset while idle",
                seed=131, plusargs=("+src_gap=10", "+sink_stall=60"))
    case.write_table((2, 4, 8, 12, 20, 28, 40), (1, 3, 6, 10, 16, 24, 34, 50))
    case.write(blk.IRQ_ENABLE, 0xF)
    for proc in range(4):
        case.send(proc, STORE, 6)
    case.send(0, COMBINE, 6)
    case.send(1, COMBINE, 6, count=3, last=False)

    case.comment("reset in mid-packet, an APB access in its first cycle")
    case.reset(3)
    case.read(blk.ID)
    case.read(blk.STATUS)
    for addr in blk.TABLE:
        case.read(addr)
    case.read(blk.IRQ_ENABLE)
    case.comment("the rest of the cut frame arrives outside any frame")
    case.follow(3)
    for proc in range(4):
        case.send(proc, COMBINE, 6)
    case.registers()

    case.comment("reset with beats in its first cycle")
    case.send(4, STORE, 8)
    case.send(4, COMBINE, 8, count=5, last=False)
    case.reset(2)
    case.send(4, FINAL, 8)
    case.send(5, STORE, 2)
    case.send(5, COMBINE, 2)
    case.registers()

    case.comment("reset while idle")
    case.reset(2)
    case.registers()
    case.send(5, FINAL, 2)
    case.send(6, STORE, 3)
    case.send(6, FINAL, 3)
    return finish(case)


# Swept packet, its NB and the NB of the COMBINE behind it
RESET_SWEEPS = ((STORE, 4, 4), (COMBINE, 3, 3))


def random_table(rng):
    thresholds = np.sort(rng.choice(np.arange(1, 100), size=7, replace=False))
    levels = np.sort(rng.choice(np.arange(0, 128), size=8, replace=False))
    return [int(value) for value in thresholds], [int(value) for value in levels]


def after_reset(case, point, proc, nb):
    """An access in the first cycle after reset, then everything that reset sets."""
    if point % 2:
        case.send(proc, FINAL, nb)
    else:
        case.read(blk.ID)
        case.read(blk.STATUS)
    case.hold_ready(False)
    case.registers()


def reset_write_bank():
    case = Case("reset_write_bank", "reset a quarter cycle after each edge of a write-back while the other bank "
                "is read, with the banks compared across it", seed=141, plusargs=("+src_gap=0", "+sink_stall=30"))
    rng = case.rng
    point = 0
    proc = 1
    for op, nb, behind_nb in RESET_SWEEPS:
        # every edge from the admission of the swept packet to past its commit
        for edge in range(nb + 6):
            swept, behind = (int(value) for value in rng.choice(np.arange(1, PROCS), size=2, replace=False))
            after_reset(case, point, proc, nb)
            case.write_table(*random_table(rng))
            case.write(blk.IRQ_ENABLE, 0xF)
            if op == COMBINE:
                case.send(swept, STORE, nb)
            case.send(behind, STORE, behind_nb)
            case.sync()
            case.delay(6)

            case.comment(f"{'STORE' if op == STORE else 'COMBINE'} on process {swept}, reset after edge {edge}")
            case.hold_ready(True)
            packet = case.since_reset
            case.send(swept, op, nb, shift=int(rng.integers(0, 4)))
            case.send(behind, COMBINE, behind_nb, shift=int(rng.integers(0, 4)))
            case.reset_at_edge(packet, edge)
            point += 1
            proc = swept

    case.comment("after the last reset, the swept process stores and combines again")
    after_reset(case, point, proc, RESET_SWEEPS[-1][1])
    case.send(proc, STORE, 4)
    case.send(proc, COMBINE, 4, shift=1)
    case.send(proc, FINAL, 4, shift=2)
    return finish(case)


# -----------------------------------------------------------------------------
# Random traffic
# -----------------------------------------------------------------------------
EXACT_PACKETS = 1000
REGISTER_PERIOD = 60


class RandomTraffic:
    def __init__(self, case):
        self.case = case
        self.rng = case.rng
        self.table_changed = False

    def nb(self):
        if self.rng.random() < 0.5:
            return int(self.rng.integers(1, 9))
        return int(self.rng.integers(1, 33))

    def job(self):
        rng = self.rng
        proc = int(rng.integers(0, PROCS))
        entry = self.case.block.entries[proc]
        if entry.valid:
            op = int(rng.choice([COMBINE, FINAL, STORE, PASS], p=[0.55, 0.2, 0.15, 0.1]))
            nb = entry.nb if op == STORE or rng.random() > 0.08 else self.nb()
        else:
            op = int(rng.choice([STORE, COMBINE, FINAL, PASS], p=[0.6, 0.2, 0.1, 0.1]))
            nb = self.nb()
        return proc, op, nb, int(rng.integers(0, 4))

    def packet(self):
        rng = self.rng
        case = self.case
        proc, op, nb, shift = self.job()
        if rng.random() > 0.04:
            case.send(proc, op, nb, shift=shift)
            return
        kind = int(rng.integers(0, 3))
        if kind == 0 and nb > 1:
            case.send(proc, op, nb, shift=shift, count=int(rng.integers(1, nb)))
        elif kind == 1:
            case.send(proc, op, nb, shift=shift, last=False)
            case.follow(int(rng.integers(1, 4)), last=rng.random() < 0.7)
        elif nb > 1:
            case.send(proc, op, nb, shift=shift, count=int(rng.integers(1, nb)), last=False)
        else:
            case.send(proc, op, nb, shift=shift)

    def release_target(self):
        rng = self.rng
        block = self.case.block
        draw = rng.random()
        if draw < 0.1:
            return None
        if draw < 0.5 and block.packet is not None:
            return block.packet.job.proc
        valid = [proc for proc in range(PROCS) if block.entries[proc].valid]
        if draw < 0.8 and valid:
            return int(rng.choice(valid))
        return int(rng.integers(0, PROCS))

    def release(self):
        rng = self.rng
        case = self.case
        rest = 0
        if case.block.packet is None and rng.random() < 0.5:
            proc, op, nb, shift = self.job()
            if nb > 1:
                count = int(rng.integers(1, nb))
                case.send(proc, op, nb, shift=shift, count=count, last=False)
                rest = nb - count
        case.sync()
        case.release(self.release_target())
        if rest:
            case.follow(rest)

    def flip(self):
        rng = self.rng
        case = self.case
        valid = [proc for proc in range(PROCS) if case.block.entries[proc].valid]
        if not valid:
            return
        proc = int(rng.choice(valid))
        case.sync()
        for _ in range(int(rng.integers(1, 3))):
            case.flip_beat(proc, int(rng.integers(0, case.block.entries[proc].nb)), int(rng.integers(0, 34)))

    def clear(self):
        rng = self.rng
        case = self.case
        case.sync()
        draw = rng.random()
        if draw < 0.4:
            case.write(blk.IRQ_STATUS, int(rng.integers(0, 16)))
        elif draw < 0.7:
            case.write(blk.PARITY_LOG, blk.PARITY_LOG_VALID)
        else:
            case.write(int(rng.choice(blk.COUNTERS)), 0, strb=int(rng.integers(1, 16)))

    def new_table(self):
        rng = self.rng
        case = self.case
        case.sync()
        case.release()
        if case.block.packet is not None:
            case.follow(case.block.packet.job.nb - case.block.packet.index)
            case.sync()
            case.release()
        thresholds = np.sort(rng.choice(np.arange(1, 100), size=7, replace=False))
        levels = np.sort(rng.choice(np.arange(0, 128), size=8, replace=False))
        case.write_table([int(value) for value in thresholds], [int(value) for value in levels])

    def run(self, packets):
        rng = self.rng
        case = self.case
        case.write(blk.IRQ_ENABLE, int(rng.integers(0, 16)))
        while case.packets < packets:
            draw = rng.random()
            if draw < 0.02:
                self.release()
            elif draw < 0.03:
                case.follow(int(rng.integers(1, 4)), last=rng.random() < 0.5)
            elif draw < 0.036:
                self.flip()
            elif draw < 0.042:
                self.clear()
            elif not self.table_changed and case.packets >= packets // 2:
                self.new_table()
                self.table_changed = True
            else:
                self.packet()
                if case.packets % REGISTER_PERIOD == 0:
                    case.registers()
        if case.block.packet is not None:
            case.follow(case.block.packet.job.nb - case.block.packet.index)
        return finish(case)


def exactness(index, seed):
    name = f"exact_{index}"
    case = Case(name, f"{EXACT_PACKETS:,} random packets with gaps, backpressure, releases and frame errors, "
                f"seed {seed}", seed=seed, plusargs=EXACT_BACKPRESSURE + (f"+seed={seed}",))
    return RandomTraffic(case).run(EXACT_PACKETS)


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
CASES = {
    "smoke": smoke,
    "no_copy_mismatch": no_copy_mismatch,
    "interlock": interlock,
    "release": release,
    "table": table,
    "values": values_case,
    "lengths": lengths,
    "phase": phase,
    "phase_rate_even": phase_rate_even,
    "phase_rate_odd": phase_rate_odd,
    "same_process": same_process,
    "frames": frames,
    "faults": faults,
    "registers": registers,
    "reset": reset,
    "reset_write_bank": reset_write_bank,
    "exact_0": lambda: exactness(0, 1301),
    "exact_1": lambda: exactness(1, 1302),
    "exact_2": lambda: exactness(2, 1303),
}


def main():
    parser = argparse.ArgumentParser(description="Write the combining buffer's top-level cases.")
    parser.add_argument("names", nargs="*", help="cases to write, all when none")
    parser.add_argument("--directory", default=str(CASE_DIR))
    args = parser.parse_args()

    selected = args.names or list(CASES)
    unknown = [name for name in selected if name not in CASES]
    if unknown:
        parser.error(f"unknown case {', '.join(unknown)}")
    for name in selected:
        case = CASES[name]()
        case.save(args.directory)
        print(case.summary_line())


if __name__ == "__main__":
    main()
