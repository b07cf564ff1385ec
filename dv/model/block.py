# =============================================================================
# block.py : register, memory and stream model of the block
# =============================================================================

from dataclasses import dataclass

from . import decoder as dec
from .registers import (  # noqa: F401
    BEATS_DISCARDED,
    CMD_READ,
    CMD_WRITE,
    CONFIG,
    CONTROL,
    COUNTER16_MAX,
    ECC_CORRECTED,
    ECC_LOG,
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

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
SLOT_BASE = (0x018, 0x028)
MEM_DATA = (0x040, 0x044, 0x048, 0x04C)

ID_VALUE = 0x48444F10
CONFIG_RESET = 0x0000FF05

MAPPED = {
    ID, CONTROL, STATUS, CONFIG, *SLOT_CTRL, *SLOT_GEOM, *SLOT_BASE,
    MEM_ADDR, MEM_CMD, MEM_STATUS, *MEM_DATA, ECC_LOG, ECC_CORRECTED,
    ECC_UNCORRECTABLE, JOBS_ADMITTED, RESULTS, ERRORS, BEATS_DISCARDED,
    IRQ_STATUS, IRQ_ENABLE,
}  # fmt: skip

REGISTER_MAP = RegisterMap(frozenset(MAPPED), ID_VALUE, CONFIG_RESET)


def geom_word(n, k, d):
    return n | (k << 8) | (d << 16)


@dataclass
class Slot:
    enable: int = 0
    geom: int = 0
    base: int = 0

    @property
    def params(self):
        return dec.SlotParams(
            n=self.geom & 0xFF,
            k=(self.geom >> 8) & 0x7F,
            d=(self.geom >> 16) & 0xFF,
            base=self.base & 0x3FC,
        )


# -----------------------------------------------------------------------------
# Block
# -----------------------------------------------------------------------------
class Block(RegisterFile):
    REGISTERS = REGISTER_MAP

    def __init__(self):
        self.memories = dec.Memories()
        self.results = []
        self.jobs = []
        self.reset()

    def reset(self):
        self.reset_registers()
        self.slots = [Slot(), Slot()]
        self.mem_data = [0, 0, 0, 0]

        self.frame = None

    # -------------------------------------------------------------------------
    # APB
    # -------------------------------------------------------------------------
    @property
    def mag_bits(self):
        return self.config & 7

    @property
    def sat_limit(self):
        return (self.config >> 8) & 0xFF

    def read_own(self):
        values = {}
        for index in range(2):
            values[SLOT_CTRL[index]] = self.slots[index].enable
            values[SLOT_GEOM[index]] = self.slots[index].geom
            values[SLOT_BASE[index]] = self.slots[index].base & 0x3FC
        for index in range(4):
            values[MEM_DATA[index]] = self.mem_data[index]
        return values

    def write_own(self, addr, data, strb):
        if addr == CONFIG:
            value = merge(self.config, data, strb) & 0xFF07
            if (value & 7) not in (3, 4, 5):
                return True
            self.config = value
            return False

        for index in range(2):
            slot = self.slots[index]
            if addr == SLOT_CTRL[index]:
                slot.enable = merge(slot.enable, data, strb) & 1
                return False
            if addr in (SLOT_GEOM[index], SLOT_BASE[index]):
                if slot.enable:
                    return True
                if addr == SLOT_GEOM[index]:
                    slot.geom = merge(slot.geom, data, strb) & 0xFF7FFF
                else:
                    slot.base = merge(slot.base, data, strb) & 0x3FC
                return False

        if addr == MEM_ADDR:
            self.mem_addr = merge(self.mem_addr, data, strb) & 0x303FF
            return False
        if addr in MEM_DATA:
            index = MEM_DATA.index(addr)
            self.mem_data[index] = merge(self.mem_data[index], data, strb)
            return False
        if addr == MEM_CMD:
            return self.memory_command(data & strobe_mask(strb))
        return False

    def memory_command(self, command):
        memory = (self.mem_addr >> 16) & 3
        address = self.mem_addr & 0x3FF
        if (command & 3) not in (CMD_WRITE, CMD_READ) or memory == 3:
            return True
        limit = 256 if memory == dec.MEM_PATTERN else 64
        if address >= limit:
            return True
        if command & CMD_WRITE and memory != dec.MEM_PATTERN and self.slots[memory].enable:
            return True

        if command & CMD_WRITE:
            data = 0
            for index in range(4):
                data |= self.mem_data[index] << (32 * index)
            self.memories.write(memory, address, data)
            return False

        data, corrected, uncorrectable = self.memories.read(memory, address)
        self.mem_data = [(data >> (32 * index)) & MASK32 for index in range(4)]
        if memory == dec.MEM_PATTERN:
            self.mem_data = [value & 0xFFFFFF for value in self.mem_data]
        self.mem_status = int(corrected) | (int(uncorrectable) << 1)
        return False

    # -------------------------------------------------------------------------
    # Soft-value stream
    # -------------------------------------------------------------------------
    def beat(self, tdata, tlast, tuser):
        sof = tuser & 1
        frame = self.frame
        if frame is not None and sof:
            self.finish(frame, dec.CAUSE_LENGTH)
            frame = None
        if frame is None:
            if not sof:
                self.beats_discarded = (self.beats_discarded + 1) & MASK32
                return
            frame = self.admit(tuser)
            if frame is None:
                return

        for lane in range(dec.SYMBOLS_PER_BEAT):
            position = 8 * frame["beat"] + lane
            if position < frame["job"].params.n:
                frame["soft"][position] = dec.soft_value((tdata >> (8 * lane)) & 0xFF)

        last_beat = frame["beat"] == frame["job"].params.beats - 1
        if tlast and not last_beat:
            self.finish(frame, dec.CAUSE_LENGTH)
        elif last_beat:
            self.finish(frame, dec.CAUSE_NONE if tlast else dec.CAUSE_LENGTH)
        else:
            frame["beat"] += 1
            self.frame = frame

    def admit(self, tuser):
        word = dec.JobWord.from_tuser(tuser)
        slot = self.slots[word.slot]
        params = slot.params
        job = dec.Job(word=word, params=params, mag_bits=self.mag_bits, sat_limit=self.sat_limit)
        self.jobs_admitted = (self.jobs_admitted + 1) & MASK32

        bad_slot = not slot.enable or not params.valid()
        if bad_slot or word.stop == dec.STOP_RESERVED or params.base + word.budget > dec.PATTERNS:
            # rest of the frame is discarded as outside-frame beats
            job.cause = dec.CAUSE_CONFIG
            self.commit(job)
            self.frame = None
            return None

        frame = {"job": job, "beat": 0, "soft": [0] * params.n}
        self.frame = frame
        return frame

    def finish(self, frame, cause):
        job = frame["job"]
        job.cause = cause
        job.soft = frame["soft"]
        self.frame = None
        self.commit(job)

    def commit(self, job):
        result, events = dec.decode(job, self.memories)
        for event in events:
            self.log_event(event)
        self.jobs.append(job)
        self.results.append(result)
        self.count_result(result)

    def log_event(self, event):
        self.count_ecc_event(event.uncorrectable)
        self.ecc_log = (
            event.syndrome
            | (event.address << 10)
            | (event.memory << 20)
            | (int(event.uncorrectable) << 22)
            | (1 << 31)
        )
