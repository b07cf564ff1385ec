# =============================================================================
# block.py : register, memory and stream model of the ORBGRAND block
# =============================================================================

import collections
from dataclasses import dataclass, field

import numpy as np

from .. import secded
from ..registers import (  # noqa: F401
    BEATS_DISCARDED,
    CMD_READ,
    CMD_WRITE,
    CONFIG,
    CONTROL,
    COUNTER16_MAX,
    ECC_CORRECTED,
    ECC_LOG,
    ECC_LOG_VALID,
    ECC_UNCORRECTABLE,
    ERRORS,
    ID,
    IRQ_ABORT_DONE,
    IRQ_ECC_CORRECTED,
    IRQ_ECC_UNCORRECTABLE,
    IRQ_ENABLE,
    IRQ_JOB_ERROR,
    IRQ_MASK,
    IRQ_RESULT,
    IRQ_STATUS,
    JOBS_ADMITTED,
    MASK32,
    MEM_ADDR,
    MEM_CMD,
    MEM_STATUS,
    RESULTS,
    SLOT_CTRL,
    SLOT_GEOM,
    STATUS,
    RegisterFile,
    RegisterMap,
    merge,
    strobe_mask,
)
from . import reference

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
MEM_DATA = 0x040

ID_VALUE = 0x48444710
CONFIG_RESET = 0x0001FF00
CONFIG_MASK = 0x0001FF00
GEOM_MASK = 0x003F01FF
MEM_ADDR_MASK = 0x000100FF

ECC_LOG_UNCORRECTABLE = 1 << 22

MAPPED = {
    ID, CONTROL, STATUS, CONFIG, *SLOT_CTRL, *SLOT_GEOM, MEM_ADDR, MEM_CMD,
    MEM_STATUS, MEM_DATA, ECC_LOG, ECC_CORRECTED, ECC_UNCORRECTABLE,
    JOBS_ADMITTED, RESULTS, ERRORS, BEATS_DISCARDED, IRQ_STATUS, IRQ_ENABLE,
}  # fmt: skip

REGISTER_MAP = RegisterMap(frozenset(MAPPED), ID_VALUE, CONFIG_RESET)

# -----------------------------------------------------------------------------
# Formats
# -----------------------------------------------------------------------------
NMIN = 16
NMAX = 256
RMAX = 32
LIM_MAX = 127
SYMBOLS_PER_BEAT = 8
WORD_BITS = 64

CAUSE_NONE = 0
CAUSE_ABORTED = 1
CAUSE_LENGTH = 2
CAUSE_CONFIG = 3
CAUSE_CODE_MEM = 4

OUTCOME_DECODED = 0
OUTCOME_ABANDONED = 1
OUTCOME_SATURATED = 2
OUTCOME_ERROR = 3

# Column memory
COLUMN = secded.Secded(32, 6)
COLUMN_BITS = COLUMN.width
COLUMNS_PER_ROW = 8
ROWS = 64
ROW_BITS = COLUMNS_PER_ROW * COLUMN_BITS


def geom_word(n, r):
    return n | (r << 16)


def beats_of(n):
    return (n + SYMBOLS_PER_BEAT - 1) // SYMBOLS_PER_BEAT


def soft_value(lane):
    value = lane & 0x3F
    return value - 64 if value & 0x20 else value


def hard_decision(value):
    return int(value < 0)


def magnitude(value):
    return min(abs(value), 31)


# -----------------------------------------------------------------------------
# Job word and slots
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class JobWord:
    slot: int
    lim: int
    tag: int

    def tuser(self):
        return 1 | (self.slot << 1) | (self.lim << 2) | (self.tag << 9)

    @classmethod
    def from_tuser(cls, tuser):
        return cls(slot=(tuser >> 1) & 1, lim=(tuser >> 2) & 0x7F, tag=(tuser >> 9) & 0xFF)


@dataclass
class Slot:
    enable: int = 0
    geom: int = 0

    @property
    def n(self):
        return self.geom & 0x1FF

    @property
    def r(self):
        return (self.geom >> 16) & 0x3F

    def valid(self):
        return NMIN <= self.n <= NMAX and 1 <= self.r <= RMAX and self.r < self.n


# -----------------------------------------------------------------------------
# Column memory
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class EccEvent:
    slot: int
    position: int
    syndrome: int
    uncorrectable: bool


class ColumnMemory:
    """Stored 39-bit columns; None where nothing was written since power-up."""

    def __init__(self):
        self.words = [[None] * COLUMNS_PER_ROW for _ in range(ROWS)]

    @staticmethod
    def locate(slot, position):
        return (slot << 5) | (position >> 3), position & 7

    def write(self, slot, position, data):
        row, column = self.locate(slot, position)
        self.words[row][column] = COLUMN.encode(data)

    def stored(self, slot, position):
        row, column = self.locate(slot, position)
        return self.words[row][column]

    def read(self, slot, position):
        word = self.stored(slot, position)
        if word is None:
            raise ValueError(f"slot {slot} column {position} was never written")
        return COLUMN.decode(word)

    def flip(self, row, bit):
        column, offset = divmod(bit, COLUMN_BITS)
        if self.words[row][column] is not None:
            self.words[row][column] ^= 1 << offset

    def copy(self):
        other = ColumnMemory()
        other.words = [list(row) for row in self.words]
        return other


def flip_position(slot, position, bit):
    """Row and row bit of bit `bit` (0 to 38) of one column."""
    row, column = ColumnMemory.locate(slot, position)
    return row, column * COLUMN_BITS + bit


# -----------------------------------------------------------------------------
# Jobs and results
# -----------------------------------------------------------------------------
@dataclass
class Job:
    word: JobWord
    n: int
    r: int
    sat_limit: int
    cause: int = CAUSE_NONE
    soft: list = field(default_factory=list)


@dataclass
class Result:
    tag: int
    slot: int
    outcome: int
    cause: int = CAUSE_NONE
    n: int = 0
    abandoned: int = 0
    lw: int = 0
    hw: int = 0
    saturated: int = 0
    codeword: int = 0
    heads: int = 0
    decoding: object = None

    @property
    def is_error(self):
        return self.outcome == OUTCOME_ERROR

    def status(self):
        return (
            self.tag
            | (self.slot << 8)
            | (self.outcome << 9)
            | (self.cause << 11)
            | (self.abandoned << 14)
            | (self.lw << 16)
            | (self.hw << 24)
            | (self.saturated << 32)
        )

    def beats(self):
        if self.is_error:
            return [self.status()]
        words = (self.n + WORD_BITS - 1) // WORD_BITS
        mask = (1 << WORD_BITS) - 1
        return [self.status()] + [(self.codeword >> (WORD_BITS * b)) & mask for b in range(words)]

    def expect_line(self, may_abort=False):
        beats = self.beats()
        heads = 0 if self.is_error else self.heads
        words = " ".join(f"{word:016x}" for word in beats)
        return f"R{len(beats)}{'A' if may_abort else ''} {heads:x} {words}"


def error_result(word, cause):
    return Result(tag=word.tag, slot=word.slot, outcome=OUTCOME_ERROR, cause=cause)


def gather(job, memory):
    """Corrected columns masked to r bits, ECC events and the cause after gather."""
    columns = []
    events = []
    cause = job.cause
    for position in range(job.n):
        read = memory.read(job.word.slot, position)
        if read.corrected or read.uncorrectable:
            events.append(EccEvent(job.word.slot, position, read.logged_syndrome, read.uncorrectable))
        if read.uncorrectable and cause == CAUSE_NONE:
            cause = CAUSE_CODE_MEM
        columns.append(read.data & ((1 << job.r) - 1))
    return columns, events, cause


def decode_job(job, memory):
    """Result and ECC events of one job, from its captured parameters."""
    if job.cause == CAUSE_CONFIG:
        return error_result(job.word, CAUSE_CONFIG), []
    columns, events, cause = gather(job, memory)
    if cause != CAUSE_NONE:
        return error_result(job.word, cause), events

    soft = job.soft[: job.n]
    hd = [hard_decision(value) for value in soft]
    mag = [magnitude(value) for value in soft]
    saturated = sum(abs(value) >= 31 for value in soft)
    decoding = reference.decode(hd, mag, columns, job.word.lim)
    guess = decoding.guess
    if saturated > job.sat_limit:
        outcome = OUTCOME_SATURATED
    elif not guess.found:
        outcome = OUTCOME_ABANDONED
    else:
        outcome = OUTCOME_DECODED
    result = Result(
        tag=job.word.tag,
        slot=job.word.slot,
        outcome=outcome,
        n=job.n,
        abandoned=int(not guess.found),
        lw=guess.lw,
        hw=guess.hw,
        saturated=saturated,
        codeword=decoding.codeword,
        heads=decoding.heads,
        decoding=decoding,
    )
    return result, events


# -----------------------------------------------------------------------------
# Block
# -----------------------------------------------------------------------------
class Block(RegisterFile):
    REGISTERS = REGISTER_MAP

    def __init__(self):
        self.memory = ColumnMemory()
        self.results = []
        self.jobs = []
        self.reset()

    def reset(self):
        self.reset_registers()
        self.slots = [Slot(), Slot()]
        self.mem_data = 0
        self.frame = None

    @property
    def sat_limit(self):
        return (self.config >> 8) & 0x1FF

    # -------------------------------------------------------------------------
    # APB
    # -------------------------------------------------------------------------
    def read_own(self):
        values = {MEM_DATA: self.mem_data}
        for index in range(2):
            values[SLOT_CTRL[index]] = self.slots[index].enable
            values[SLOT_GEOM[index]] = self.slots[index].geom
        return values

    def write_own(self, addr, data, strb):
        if addr == CONFIG:
            self.config = merge(self.config, data, strb) & CONFIG_MASK
            return False

        for index in range(2):
            slot = self.slots[index]
            if addr == SLOT_CTRL[index]:
                slot.enable = merge(slot.enable, data, strb) & 1
                return False
            if addr == SLOT_GEOM[index]:
                if slot.enable:
                    return True
                slot.geom = merge(slot.geom, data, strb) & GEOM_MASK
                return False

        if addr == MEM_ADDR:
            self.mem_addr = merge(self.mem_addr, data, strb) & MEM_ADDR_MASK
            return False
        if addr == MEM_DATA:
            self.mem_data = merge(self.mem_data, data, strb)
            return False
        if addr == MEM_CMD:
            return self.memory_command(data & strobe_mask(strb))
        return False

    @property
    def mem_slot(self):
        return (self.mem_addr >> 16) & 1

    @property
    def mem_position(self):
        return self.mem_addr & 0xFF

    def memory_command(self, command):
        command &= CMD_WRITE | CMD_READ
        if command not in (CMD_WRITE, CMD_READ):
            return True
        slot = self.mem_slot
        if command == CMD_WRITE:
            if self.slots[slot].enable:
                return True
            self.memory.write(slot, self.mem_position, self.mem_data)
            return False
        read = self.memory.read(slot, self.mem_position)
        self.mem_data = read.data
        self.mem_status = int(read.corrected) | (int(read.uncorrectable) << 1)
        return False

    # -------------------------------------------------------------------------
    # Soft-value stream
    # -------------------------------------------------------------------------
    def beat(self, tdata, tlast, tuser):
        sof = tuser & 1
        frame = self.frame
        if frame is not None and sof:
            self.finish(frame, CAUSE_LENGTH)
            frame = None
        if frame is None:
            if not sof:
                self.beats_discarded = (self.beats_discarded + 1) & MASK32
                return
            frame = self.admit(tuser)
            if frame is None:
                return

        job = frame["job"]
        for lane in range(SYMBOLS_PER_BEAT):
            position = SYMBOLS_PER_BEAT * frame["beat"] + lane
            if position < job.n:
                frame["soft"][position] = soft_value((tdata >> (8 * lane)) & 0xFF)

        last_beat = frame["beat"] == beats_of(job.n) - 1
        if tlast and not last_beat:
            self.finish(frame, CAUSE_LENGTH)
        elif last_beat:
            self.finish(frame, CAUSE_NONE if tlast else CAUSE_LENGTH)
        else:
            frame["beat"] += 1
            self.frame = frame

    def admit(self, tuser):
        word = JobWord.from_tuser(tuser)
        slot = self.slots[word.slot]
        job = Job(word=word, n=slot.n, r=slot.r, sat_limit=self.sat_limit)
        self.jobs_admitted = (self.jobs_admitted + 1) & MASK32
        if not slot.enable or not slot.valid():
            # the rest of the frame is discarded as beats outside a frame
            job.cause = CAUSE_CONFIG
            self.commit(job)
            self.frame = None
            return None
        frame = {"job": job, "beat": 0, "soft": [0] * slot.n}
        self.frame = frame
        return frame

    def finish(self, frame, cause):
        job = frame["job"]
        job.cause = cause
        job.soft = frame["soft"]
        self.frame = None
        self.commit(job)

    def commit(self, job):
        result, events = decode_job(job, self.memory)
        self.log_events(events)
        self.jobs.append(job)
        self.results.append(result)
        self.count_result(result)

    def log_events(self, events):
        for event in events:
            self.count_ecc_event(event.uncorrectable)

        # one row of a slot a cycle, in row order
        rows = collections.defaultdict(list)
        for event in events:
            rows[event.position // COLUMNS_PER_ROW].append(event)
        for row in sorted(rows):
            self.log_row(rows[row])

    def log_row(self, events):
        uncorrectable = [event for event in events if event.uncorrectable]
        logged_uncorrectable = self.ecc_log & ECC_LOG_VALID and self.ecc_log & ECC_LOG_UNCORRECTABLE
        if uncorrectable:
            kept = max(uncorrectable, key=lambda event: event.position)
        elif logged_uncorrectable:
            return
        else:
            kept = max(events, key=lambda event: event.position)
        self.ecc_log = (
            kept.syndrome
            | (kept.position << 8)
            | (kept.slot << 16)
            | (ECC_LOG_UNCORRECTABLE if kept.uncorrectable else 0)
            | ECC_LOG_VALID
        )

    # -------------------------------------------------------------------------
    # Abort and reset, as far as the ports show them
    # -------------------------------------------------------------------------
    def abort(self, committed, end=None):
        """Results from index committed up to end, and a frame being received,
        come back aborted."""
        for index in range(committed, len(self.results) if end is None else end):
            old = self.results[index]
            if not old.is_error:
                self.errors = (self.errors + 1) & MASK32
            self.results[index] = error_result(JobWord(old.slot, 0, old.tag), CAUSE_ABORTED)
            self.irq_status |= IRQ_JOB_ERROR
        if self.frame is not None:
            job = self.frame["job"]
            self.frame = None
            self.results.append(error_result(job.word, CAUSE_ABORTED))
            self.count_result(self.results[-1])
        self.irq_status |= IRQ_ABORT_DONE


def codeword_soft(codeword_bits, error_bits, mag):
    """Soft values of a frame: sign from codeword XOR error, magnitude mag.
    A symbol of magnitude 0 reads as hard decision 0 whatever is asked."""
    values = []
    for bit, error, level in zip(codeword_bits, error_bits, mag):
        level = int(level)
        values.append(-level if (int(bit) ^ int(error)) else level)
    return np.array(values, dtype=np.int64)
