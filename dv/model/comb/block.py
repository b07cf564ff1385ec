# =============================================================================
# block.py : transaction-level model of the soft-combining buffer
# =============================================================================

from dataclasses import dataclass

import numpy as np

from ..registers import MASK32, merge, strobe_mask
from . import values

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
ID = 0x000
STATUS = 0x004
RELEASE = 0x008
QTHRESH0 = 0x010
QTHRESH1 = 0x014
QLEVEL0 = 0x018
QLEVEL1 = 0x01C
IRQ_STATUS = 0x020
IRQ_ENABLE = 0x024
PARITY_LOG = 0x030
PACKETS = 0x040
COMBINED = 0x044
PARITY_EVENTS = 0x048
FRAME_EVENTS = 0x04C
MISMATCH_EVENTS = 0x050
NO_COPY_EVENTS = 0x054
BEATS_PASSED = 0x058
ENTRY0 = 0x080

PROCS = 16
ENTRY = tuple(ENTRY0 + 4 * proc for proc in range(PROCS))
TABLE = (QTHRESH0, QTHRESH1, QLEVEL0, QLEVEL1)
COUNTERS = (PACKETS, COMBINED, PARITY_EVENTS, FRAME_EVENTS, MISMATCH_EVENTS, NO_COPY_EVENTS, BEATS_PASSED)
MAPPED = frozenset((ID, STATUS, RELEASE, *TABLE, IRQ_STATUS, IRQ_ENABLE, PARITY_LOG, *COUNTERS, *ENTRY))

ADDRESS_MASK = 0xFFC
ID_VALUE = 0x48444310
TABLE_MASK = {QTHRESH0: 0x7F7F7F7F, QTHRESH1: 0x007F7F7F, QLEVEL0: 0x7F7F7F7F, QLEVEL1: 0x7F7F7F7F}

RELEASE_ALL = 1 << 8
PARITY_LOG_VALID = 1 << 31

# Registers whose value depends on timing unless read after a sync point
TIMED_READS = frozenset((STATUS, IRQ_STATUS, PARITY_LOG, *COUNTERS, *ENTRY))
TIMED_WRITES = frozenset((RELEASE, *TABLE, IRQ_STATUS, PARITY_LOG, *COUNTERS))

# -----------------------------------------------------------------------------
# Events
# -----------------------------------------------------------------------------
EVENT_PARITY = 0
EVENT_FRAME = 1
EVENT_MISMATCH = 2
EVENT_NO_COPY = 3
IRQ_MASK = 0xF
EVENT_COUNTER = {
    EVENT_PARITY: PARITY_EVENTS,
    EVENT_FRAME: FRAME_EVENTS,
    EVENT_MISMATCH: MISMATCH_EVENTS,
    EVENT_NO_COPY: NO_COPY_EVENTS,
}

# -----------------------------------------------------------------------------
# Stream formats
# -----------------------------------------------------------------------------
PASS = 0
STORE = 1
COMBINE = 2
FINAL = 3

COPY_NONE = 0
COPY_USED = 1
COPY_MISSING = 2
COPY_MISMATCH = 3

LANES = values.LANES
NB_MAX = 32
COPIES_MAX = 15
DOWN_BITS = 21
DOWN_MASK = (1 << DOWN_BITS) - 1
OUT_TUSER_MASK = (1 << (DOWN_BITS + 1)) - 1
TUSER_MASK = (1 << 35) - 1
TDATA_MASK = (1 << 64) - 1

BANK_WORDS = 256
HALVES = 2
HALF_LANES = LANES // HALVES


@dataclass(frozen=True)
class Job:
    proc: int
    op: int
    shift: int
    nb: int

    def fields(self):
        return (self.proc << 22) | (self.op << 26) | (self.shift << 28) | ((self.nb - 1) << 30)

    @classmethod
    def from_tuser(cls, tuser):
        fields = tuser >> 22
        return cls(proc=fields & 0xF, op=(fields >> 4) & 3, shift=(fields >> 6) & 3, nb=((fields >> 8) & 0x1F) + 1)


def make_tuser(job=None, down=0, sof=True):
    """Input tuser of a beat; the block fields are read on a SOF beat only."""
    tuser = int(sof) | ((down & DOWN_MASK) << 1)
    if job is not None:
        tuser |= job.fields()
    return tuser


def pack_bytes(byte_values):
    """Bytes in ascending order from bit 0, as lanes in a beat or fields in a register."""
    data = 0
    for index, byte in enumerate(byte_values):
        data |= (int(byte) & 0xFF) << (8 * index)
    return data


def table_words(thresholds, levels):
    return {
        QTHRESH0: pack_bytes(thresholds[0:4]),
        QTHRESH1: pack_bytes(thresholds[4:7]),
        QLEVEL0: pack_bytes(levels[0:4]),
        QLEVEL1: pack_bytes(levels[4:8]),
    }


def beat_lanes(tdata):
    return [(tdata >> (8 * lane)) & 0xFF for lane in range(LANES)]


def memory_location(proc, index):
    """Bank and word of beat index of a process."""
    return index % 2, 16 * proc + index // 2


# -----------------------------------------------------------------------------
# Entries and packets
# -----------------------------------------------------------------------------
@dataclass
class Entry:
    valid: bool = False
    nb: int = 1
    copies: int = 0

    def word(self):
        if not self.valid:
            return 0
        return 1 | ((self.nb - 1) << 8) | (self.copies << 16)


@dataclass
class Packet:
    job: Job
    copy: int
    copies_seen: int
    index: int = 0
    frame_error: bool = False
    released: bool = False


@dataclass(frozen=True)
class OutputBeat:
    tuser: int
    tdata: int
    tlast: int

    def line(self):
        return f"O {self.tuser:06x} {self.tdata:016x} {self.tlast:d}"


RESET_MARK = "X"


class TimingError(RuntimeError):
    """A command whose outcome depends on timing was given without a sync point."""


# -----------------------------------------------------------------------------
# Block
# -----------------------------------------------------------------------------
class Block:
    def __init__(self):
        # None marks a word that holds unknown power-up contents
        self.banks = [[None] * BANK_WORDS for _ in range(2)]
        self.output = []
        self.reset()

    def reset(self):
        self.fresh = [[False] * BANK_WORDS for _ in range(2)]
        self.entries = [Entry() for _ in range(PROCS)]
        self.thresholds = list(values.DEFAULT_THRESHOLDS)
        self.levels = list(values.DEFAULT_LEVELS)
        self.counters = dict.fromkeys(COUNTERS, 0)
        self.parity_log = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.frame_beat = None
        self.packet = None
        self.settled = True
        self.writes = []

    # -------------------------------------------------------------------------
    # Testbench commands
    # -------------------------------------------------------------------------
    def sync(self):
        self.settled = True
        self.writes = []

    def assert_reset(self):
        self.output.append(RESET_MARK)
        self.reset()

    def flip(self, bank, word, bit):
        self.require_settled("bit flip")
        if self.banks[bank][word] is not None:
            self.banks[bank][word] ^= 1 << bit

    def require_settled(self, what):
        if not self.settled:
            raise TimingError(f"{what} without a sync point after the last beat")

    def expect_lines(self):
        return [RESET_MARK if beat == RESET_MARK else beat.line() for beat in self.output]

    # -------------------------------------------------------------------------
    # State seen at the ports
    # -------------------------------------------------------------------------
    @property
    def irq(self):
        return int(bool(self.irq_status & self.irq_enable))

    @property
    def in_flight(self):
        return int(self.packet is not None)

    @property
    def valid_entries(self):
        return sum(entry.valid for entry in self.entries)

    def table_words(self):
        return table_words(self.thresholds, self.levels)

    def set_table_word(self, addr, word):
        fields = [(word >> (8 * byte)) & values.TABLE_VALUE_MASK for byte in range(4)]
        if addr == QTHRESH0:
            self.thresholds[0:4] = fields
        elif addr == QTHRESH1:
            self.thresholds[4:7] = fields[0:3]
        elif addr == QLEVEL0:
            self.levels[0:4] = fields
        else:
            self.levels[4:8] = fields

    # -------------------------------------------------------------------------
    # APB
    # -------------------------------------------------------------------------
    def read(self, addr):
        """Return (prdata, pslverr) of a read."""
        addr &= ADDRESS_MASK
        if addr not in MAPPED:
            return 0, True
        if addr in TIMED_READS:
            self.require_settled(f"read of {addr:03x}")
        if addr in ENTRY:
            return self.entries[ENTRY.index(addr)].word(), False
        if addr in COUNTERS:
            return self.counters[addr], False
        registers = {
            ID: ID_VALUE,
            STATUS: self.in_flight | (self.valid_entries << 8),
            RELEASE: 0,
            IRQ_STATUS: self.irq_status,
            IRQ_ENABLE: self.irq_enable,
            PARITY_LOG: self.parity_log,
        }
        registers.update(self.table_words())
        return registers[addr], False

    def write(self, addr, data, strb=0xF):
        """Apply a write and return pslverr."""
        addr &= ADDRESS_MASK
        if addr not in MAPPED:
            return True
        if addr in TIMED_WRITES:
            self.require_settled(f"write to {addr:03x}")
        mask = strobe_mask(strb)

        if addr == RELEASE:
            if strb & 1:
                if strb & 2 and data & RELEASE_ALL:
                    for proc in range(PROCS):
                        self.release(proc)
                else:
                    self.release(data & 0xF)
            return False

        if addr in TABLE:
            if self.valid_entries or self.packet is not None:
                return True
            word = merge(self.table_words()[addr], data, strb) & TABLE_MASK[addr]
            self.set_table_word(addr, word)
            return False

        if addr == IRQ_STATUS:
            self.irq_status &= ~(data & mask & IRQ_MASK)
        elif addr == IRQ_ENABLE:
            self.irq_enable = merge(self.irq_enable, data, strb) & IRQ_MASK
        elif addr == PARITY_LOG:
            # the logged fields are kept, as in the decoders' ECC_LOG
            if data & mask & PARITY_LOG_VALID:
                self.parity_log &= ~PARITY_LOG_VALID
        elif addr in COUNTERS and strb:
            self.counters[addr] = 0
        return False

    def release(self, proc):
        # after a sync point only the packet of an open frame can be in flight
        if self.packet is not None and self.packet.job.proc == proc:
            self.packet.released = True
        else:
            self.entries[proc] = Entry()

    # -------------------------------------------------------------------------
    # Events and counters
    # -------------------------------------------------------------------------
    def count(self, addr):
        self.counters[addr] = min(self.counters[addr] + 1, MASK32)

    def event(self, event):
        self.count(EVENT_COUNTER[event])
        self.irq_status |= 1 << event

    def parity_event(self, proc, index, half):
        self.event(EVENT_PARITY)
        if not self.parity_log & PARITY_LOG_VALID:
            self.parity_log = proc | (index << 8) | (half << 16) | PARITY_LOG_VALID

    # -------------------------------------------------------------------------
    # Input stream
    # -------------------------------------------------------------------------
    def beat(self, tuser, tdata, tlast):
        """Take one input beat and return its output beat."""
        tuser &= TUSER_MASK
        tdata &= TDATA_MASK
        tlast = int(bool(tlast))
        self.settled = False

        if tuser & 1:
            if self.packet is not None:
                self.packet.frame_error = True
                self.commit()
            self.frame_beat = 0
            self.admit(Job.from_tuser(tuser))

        packet = self.packet
        if self.frame_beat is None or packet is None or packet.job.op == PASS:
            self.count(BEATS_PASSED)
            data = tdata
        else:
            data = self.packet_beat(packet, tdata)

        if packet is not None:
            index = packet.index
            packet.index += 1
            if index == packet.job.nb - 1:
                packet.frame_error |= not tlast
                self.commit()
            elif tlast:
                packet.frame_error = True
                self.commit()
        if self.frame_beat is not None:
            self.frame_beat = None if tlast else self.frame_beat + 1

        beat = OutputBeat(tuser & OUT_TUSER_MASK, data, tlast)
        self.output.append(beat)
        return beat

    def admit(self, job):
        entry = self.entries[job.proc]
        copy = COPY_NONE
        if job.op in (COMBINE, FINAL):
            if not entry.valid:
                copy = COPY_MISSING
            elif entry.nb != job.nb:
                copy = COPY_MISMATCH
            else:
                copy = COPY_USED
        self.packet = Packet(job=job, copy=copy, copies_seen=entry.copies)

    def packet_beat(self, packet, tdata):
        job = packet.job
        value = values.lane_value(beat_lanes(tdata))
        stored = np.zeros(LANES, dtype=np.int64)
        if packet.copy == COPY_USED:
            stored = self.read_stored(job.proc, packet.index)
        total = values.combine(stored, value)
        if job.op in (STORE, COMBINE):
            self.write_stored(job.proc, packet.index, total)
        return pack_bytes(values.lane_byte(values.output_value(total, job.shift)))

    def read_stored(self, proc, index):
        bank, address = memory_location(proc, index)
        word = self.banks[bank][address]
        if word is None or not self.fresh[bank][address]:
            raise AssertionError(f"bank {bank} word {address:02x} read before any write since reset")
        stored = values.decompress(values.word_codes(word), self.levels)
        halves_ok = values.word_halves_ok(word)
        for half in range(HALVES):
            if not halves_ok[half]:
                stored[HALF_LANES * half : HALF_LANES * (half + 1)] = 0
                self.parity_event(proc, index, half)
        return stored

    def write_stored(self, proc, index, total):
        bank, address = memory_location(proc, index)
        word = int(values.pack_word(values.compress(total, self.thresholds)))
        self.banks[bank][address] = word
        self.fresh[bank][address] = True
        self.writes.append((bank, address, word))

    # -------------------------------------------------------------------------
    # Commit
    # -------------------------------------------------------------------------
    def commit(self):
        packet = self.packet
        job = packet.job
        self.packet = None
        self.count(PACKETS)
        if packet.copy == COPY_USED:
            self.count(COMBINED)
        if packet.frame_error:
            self.event(EVENT_FRAME)
        if packet.copy == COPY_MISMATCH:
            self.event(EVENT_MISMATCH)
        if packet.copy == COPY_MISSING:
            self.event(EVENT_NO_COPY)

        if packet.released or (job.op != PASS and packet.frame_error) or job.op == FINAL:
            self.entries[job.proc] = Entry()
        elif job.op == STORE or (job.op == COMBINE and packet.copy != COPY_USED):
            self.entries[job.proc] = Entry(True, job.nb, 1)
        elif job.op == COMBINE:
            self.entries[job.proc] = Entry(True, job.nb, min(packet.copies_seen + 1, COPIES_MAX))


# -----------------------------------------------------------------------------
# Case replay
# -----------------------------------------------------------------------------
class CaseError(ValueError):
    pass


def replay(stim_lines, block=None):
    """Run stim.txt lines on a model, check its APB lines and return the model.

    The model's expect lines then give expect.txt.
    """
    block = Block() if block is None else block
    listed = []
    for number, text in enumerate(stim_lines, 1):
        fields = text.split()
        if not fields or fields[0].startswith("#"):
            continue
        try:
            run_line(block, fields, listed)
        except CaseError as error:
            raise CaseError(f"stim line {number}: {text.strip()}: {error}") from None
    if listed:
        raise CaseError("M lines at the end without their XE")
    return block


def run_line(block, fields, listed):
    """Run one stim line. listed holds the M lines that wait for their XE."""
    command = fields[0]
    if command == "M":
        write = (int(fields[1], 10), int(fields[2], 16), int(fields[3], 16))
        if write not in block.writes:
            raise CaseError("no such write by the model since the last sync point")
        listed.append(write)
        return
    if command == "XE":
        # the listed words must be every write since the last sync point
        if sorted(listed) != sorted(block.writes):
            raise CaseError(f"M lines list {len(listed)} writes, the model made {len(block.writes)}")
        listed.clear()
        block.assert_reset()
        return
    if listed:
        raise CaseError("M lines must come right before their XE")
    numbers = [int(field, 16) for field in fields[1:]]
    if command == "B":
        tuser, tdata, tlast = numbers
        block.beat(tuser, tdata, tlast)
    elif command in ("W", "WE", "WS"):
        addr, data = numbers[0:2]
        strb = numbers[2] if command == "WS" else 0xF
        if block.write(addr, data, strb) != (command == "WE"):
            raise CaseError("PSLVERR differs from the model")
    elif command == "R":
        addr, data, mask = numbers
        read, error = block.read(addr)
        if error or (read ^ data) & mask:
            raise CaseError(f"model reads {read:08x}, error {int(error)}")
    elif command == "RE":
        if block.read(numbers[0]) != (0, True):
            raise CaseError("model reads without PSLVERR")
    elif command == "S":
        block.sync()
    elif command == "F":
        block.flip(numbers[0], numbers[1], int(fields[3], 10))
    elif command == "X":
        block.assert_reset()
    elif command not in ("D", "T"):
        raise CaseError(f"unknown command {command}")
