# =============================================================================
# registers.py : APB register rules common to both blocks
# =============================================================================

from dataclasses import dataclass

MASK32 = 0xFFFFFFFF
COUNTER16_MAX = 0xFFFF

IRQ_RESULT = 1 << 0
IRQ_ECC_CORRECTED = 1 << 1
IRQ_ECC_UNCORRECTABLE = 1 << 2
IRQ_JOB_ERROR = 1 << 3
IRQ_ABORT_DONE = 1 << 4
IRQ_MASK = 0x1F

ECC_LOG_VALID = 1 << 31

CMD_WRITE = 1
CMD_READ = 2


def strobe_mask(strb):
    mask = 0
    for byte in range(4):
        if (strb >> byte) & 1:
            mask |= 0xFF << (8 * byte)
    return mask


def merge(old, data, strb):
    mask = strobe_mask(strb)
    return (old & ~mask) | (data & mask)


# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
# Offsets that both blocks give the same registers
ID = 0x000
CONTROL = 0x004
STATUS = 0x008
CONFIG = 0x00C
SLOT_CTRL = (0x010, 0x020)
SLOT_GEOM = (0x014, 0x024)
MEM_ADDR = 0x030
MEM_CMD = 0x034
MEM_STATUS = 0x038
ECC_LOG = 0x050
ECC_CORRECTED = 0x054
ECC_UNCORRECTABLE = 0x058
JOBS_ADMITTED = 0x060
RESULTS = 0x064
ERRORS = 0x068
BEATS_DISCARDED = 0x06C
IRQ_STATUS = 0x070
IRQ_ENABLE = 0x074


@dataclass(frozen=True)
class RegisterMap:
    """Every mapped offset of a block and the reset values that differ."""

    mapped: frozenset
    id_value: int
    config_reset: int
    id: int = ID
    control: int = CONTROL
    status: int = STATUS
    config: int = CONFIG
    mem_addr: int = MEM_ADDR
    mem_cmd: int = MEM_CMD
    mem_status: int = MEM_STATUS
    ecc_log: int = ECC_LOG
    ecc_corrected: int = ECC_CORRECTED
    ecc_uncorrectable: int = ECC_UNCORRECTABLE
    jobs_admitted: int = JOBS_ADMITTED
    results: int = RESULTS
    errors: int = ERRORS
    beats_discarded: int = BEATS_DISCARDED
    irq_status: int = IRQ_STATUS
    irq_enable: int = IRQ_ENABLE

    def counters(self):
        """Counters that a write clears, by the attribute that holds each."""
        return {
            self.ecc_corrected: "ecc_corrected",
            self.ecc_uncorrectable: "ecc_uncorrectable",
            self.jobs_admitted: "jobs_admitted",
            self.results: "results_count",
            self.errors: "errors",
            self.beats_discarded: "beats_discarded",
        }


# -----------------------------------------------------------------------------
# Register file
# -----------------------------------------------------------------------------
class RegisterFile:
    """Shared registers of a block model. A subclass sets REGISTERS and handles
    its own registers in write_own and read_own."""

    REGISTERS = None

    def reset_registers(self):
        self.config = self.REGISTERS.config_reset
        self.mem_addr = 0
        self.mem_status = 0
        self.ecc_log = 0
        for name in self.REGISTERS.counters().values():
            setattr(self, name, 0)
        self.irq_status = 0
        self.irq_enable = 0

    @property
    def irq(self):
        return int(bool(self.irq_status & self.irq_enable))

    # -------------------------------------------------------------------------
    # APB
    # -------------------------------------------------------------------------
    def read(self, addr):
        """Return (data, pslverr) of a read with every job finished."""
        registers = self.REGISTERS
        if addr not in registers.mapped:
            return 0, True
        values = {
            registers.id: registers.id_value,
            registers.control: 0,
            registers.status: 0,
            registers.config: self.config,
            registers.mem_addr: self.mem_addr,
            registers.mem_cmd: 0,
            registers.mem_status: self.mem_status,
            registers.ecc_log: self.ecc_log,
            registers.irq_status: self.irq_status,
            registers.irq_enable: self.irq_enable,
        }
        for offset, name in registers.counters().items():
            values[offset] = getattr(self, name)
        values.update(self.read_own())
        return values[addr], False

    def write(self, addr, data, strb=0xF):
        """Apply one APB write and return pslverr."""
        registers = self.REGISTERS
        if addr not in registers.mapped:
            return True
        mask = strobe_mask(strb)
        counters = registers.counters()

        if addr == registers.control:
            # an abort with nothing in flight completes at once
            if mask & data & 1:
                self.irq_status |= IRQ_ABORT_DONE
            return False

        if addr == registers.ecc_log:
            if mask & data & ECC_LOG_VALID:
                self.ecc_log &= ~ECC_LOG_VALID
            return False
        if addr == registers.irq_status:
            self.irq_status &= ~(data & mask & IRQ_MASK)
            return False
        if addr == registers.irq_enable:
            self.irq_enable = merge(self.irq_enable, data, strb) & IRQ_MASK
            return False

        # any byte written clears a counter
        if addr in counters:
            if strb:
                setattr(self, counters[addr], 0)
            return False
        return self.write_own(addr, data, strb)

    def read_own(self):
        """Values of the block's own registers, by offset."""
        return {}

    def write_own(self, addr, data, strb):
        """Apply a write to a register of the block's own and return pslverr."""
        return False

    # -------------------------------------------------------------------------
    # Events
    # -------------------------------------------------------------------------
    def count_result(self, result):
        self.results_count = (self.results_count + 1) & MASK32
        self.irq_status |= IRQ_RESULT
        if result.is_error:
            self.errors = (self.errors + 1) & MASK32
            self.irq_status |= IRQ_JOB_ERROR

    def count_ecc_event(self, uncorrectable):
        if uncorrectable:
            self.ecc_uncorrectable = min(self.ecc_uncorrectable + 1, COUNTER16_MAX)
            self.irq_status |= IRQ_ECC_UNCORRECTABLE
        else:
            self.ecc_corrected = min(self.ecc_corrected + 1, COUNTER16_MAX)
            self.irq_status |= IRQ_ECC_CORRECTED
