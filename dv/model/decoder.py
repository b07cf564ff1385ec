# =============================================================================
# decoder.py : bit-exact transaction-level model of the decoder
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from . import secded

# -----------------------------------------------------------------------------
# Formats
# -----------------------------------------------------------------------------
NMAX = 128
KMAX = 64
WINDOW = 24
LANES = 4
PATTERNS = 1024
MAG_MAX = 31
SYMBOLS_PER_BEAT = 8

STOP_OFF = 0
STOP_BGWG = 1
STOP_GMD = 2
STOP_RESERVED = 3

OUTCOME_CERTIFIED = 0
OUTCOME_EXHAUSTED = 1
OUTCOME_SATURATED = 2
OUTCOME_ERROR = 3

CAUSE_NONE = 0
CAUSE_ABORTED = 1
CAUSE_LENGTH = 2
CAUSE_CONFIG = 3
CAUSE_CODE_MEM = 4
CAUSE_RANK = 5
CAUSE_PATTERN_MEM = 6

MEM_SLOT0 = 0
MEM_SLOT1 = 1
MEM_PATTERN = 2


@dataclass
class JobWord:
    slot: int
    budget: int
    stop: int
    tag: int

    def tuser(self):
        if not (0 <= self.slot <= 1 and 1 <= self.budget <= 1024
                and 0 <= self.stop <= 3 and 0 <= self.tag <= 0xFF):
            raise ValueError(f"job word field out of range: {self}")
        return (
            1
            | (self.slot << 1)
            | ((self.budget - 1) << 2)
            | (self.stop << 12)
            | (self.tag << 14)
        )

    @classmethod
    def from_tuser(cls, tuser):
        return cls(
            slot=(tuser >> 1) & 1,
            budget=((tuser >> 2) & 0x3FF) + 1,
            stop=(tuser >> 12) & 3,
            tag=(tuser >> 14) & 0xFF,
        )


@dataclass
class SlotParams:
    n: int
    k: int
    d: int
    base: int

    def valid(self):
        return 1 <= self.k <= KMAX and self.k <= self.n <= NMAX and 1 <= self.d <= self.n - self.k + 1

    @property
    def beats(self):
        return (self.n + SYMBOLS_PER_BEAT - 1) // SYMBOLS_PER_BEAT

    @property
    def window(self):
        return min(WINDOW, self.k)


@dataclass
class EccEvent:
    memory: int
    address: int
    syndrome: int
    uncorrectable: bool


@dataclass
class Result:
    tag: int
    slot: int
    outcome: int
    cause: int = CAUSE_NONE
    stop_fired: bool = False
    no_runner: bool = False
    patterns: int = 0
    metric: int = 0
    margin: int = 0
    saturated: int = 0
    message: int = 0
    codeword: int = 0

    # search trace for case selection, not part of the result
    best_index: int = -1
    runner_index: int = -1
    certified_index: int = -1
    trace: list = field(default_factory=list)

    @property
    def is_error(self):
        return self.outcome == OUTCOME_ERROR

    def status(self):
        return (
            self.tag
            | (self.slot << 8)
            | (self.outcome << 9)
            | (self.cause << 11)
            | (int(self.stop_fired) << 14)
            | (int(self.no_runner) << 15)
            | (self.patterns << 16)
            | (self.metric << 32)
            | (self.margin << 44)
            | (self.saturated << 56)
        )

    def beats(self):
        if self.is_error:
            return [self.status()]
        mask64 = (1 << 64) - 1
        return [self.status(), self.message, self.codeword & mask64, self.codeword >> 64]

    def expect_line(self):
        words = " ".join(f"{word:016x}" for word in self.beats())
        return ("R1 " if self.is_error else "R4 ") + words


def error_result(job, cause):
    return Result(tag=job.tag, slot=job.slot, outcome=OUTCOME_ERROR, cause=cause)


# -----------------------------------------------------------------------------
# Symbols
# -----------------------------------------------------------------------------
def soft_value(lane):
    value = lane & 0x3F
    return value - 64 if value & 0x20 else value


@dataclass
class Symbols:
    n: int
    hd: int
    mag: list
    saturated: int

    @property
    def mag_sum(self):
        return sum(self.mag)

    @property
    def mag_max(self):
        return max(self.mag, default=0)


def split(soft, n):
    hd = 0
    mag = []
    saturated = 0
    for p in range(n):
        value = int(soft[p])
        if value < 0:
            hd |= 1 << p
        mag.append(min(abs(value), MAG_MAX))
        if abs(value) >= MAG_MAX:
            saturated += 1
    return Symbols(n=n, hd=hd, mag=mag, saturated=saturated)


# -----------------------------------------------------------------------------
# Ranking and reduction
# -----------------------------------------------------------------------------
def coarse(mag, mag_bits):
    return mag >> (5 - mag_bits)


def floor_value(mag, mag_bits):
    return coarse(mag, mag_bits) << (5 - mag_bits)


def rank(mag, mag_bits):
    # Python's sort is stable, so equal keys keep ascending position order
    return sorted(range(len(mag)), key=lambda p: -coarse(mag[p], mag_bits))


@dataclass
class Reduction:
    rows: list
    pivot_rows: list
    pivot_cols: list
    deferred: list


def reduce(generator_rows, n, k, order):
    column_mask = (1 << n) - 1
    rows = [row & column_mask for row in generator_rows[:k]]
    is_pivot = [False] * k
    pivot_rows = []
    pivot_cols = []
    deferred = []

    for column in order:
        if len(pivot_rows) == k:
            break
        pivot = next(
            (r for r in range(k) if not is_pivot[r] and (rows[r] >> column) & 1),
            None,
        )
        if pivot is None:
            deferred.append(column)
            continue
        is_pivot[pivot] = True
        pivot_rows.append(pivot)
        pivot_cols.append(column)
        for r in range(k):
            if r != pivot and (rows[r] >> column) & 1:
                rows[r] ^= rows[pivot]

    return Reduction(rows=rows, pivot_rows=pivot_rows, pivot_cols=pivot_cols, deferred=deferred)


def base_codeword(reduction, hd):
    base = 0
    for row, column in zip(reduction.pivot_rows, reduction.pivot_cols):
        if (hd >> column) & 1:
            base ^= reduction.rows[row]
    return base


def window_rows(reduction, k):
    width = min(WINDOW, k)
    return [reduction.rows[reduction.pivot_rows[k - 1 - j]] for j in range(width)]


# -----------------------------------------------------------------------------
# Candidates and metric
# -----------------------------------------------------------------------------
def to_bits(value, width):
    return np.array([(value >> j) & 1 for j in range(width)], dtype=np.int64)


def candidate_metrics(base, window, masks, symbols):
    n = symbols.n
    width = len(window)
    mask_bits = np.array([[(mask >> j) & 1 for j in range(width)] for mask in masks], dtype=np.int64)
    mask_bits = mask_bits.reshape(len(masks), width)
    window_bits = np.array([to_bits(row, n) for row in window], dtype=np.int64).reshape(width, n)
    words = (mask_bits @ window_bits + to_bits(base, n)[None, :]) & 1
    differs = words ^ to_bits(symbols.hd, n)[None, :]
    return differs @ np.array(symbols.mag, dtype=np.int64), words


def bits_value(bits):
    value = 0
    for j, bit in enumerate(bits):
        if bit:
            value |= 1 << j
    return value


def metric(word, symbols):
    diff = word ^ symbols.hd
    return sum(symbols.mag[p] for p in range(symbols.n) if (diff >> p) & 1)


# -----------------------------------------------------------------------------
# Stop rules
# -----------------------------------------------------------------------------
def bgwg_certifies(word, lam, weight, order, mrb, symbols, d, mag_bits):
    n = symbols.n
    tail_len = max(d - weight, 0)
    tail = set(order[n - tail_len :]) if tail_len else set()
    diff = word ^ symbols.hd
    for p in range(n):
        if (diff >> p) & 1 and symbols.mag[p] > 0 and p not in mrb and p not in tail:
            return False
    bound = sum(floor_value(symbols.mag[p], mag_bits) for p in tail if not (diff >> p) & 1)
    return lam < bound


def gmd_certifies(lam, symbols, d):
    return symbols.mag_max * (symbols.n - d) < symbols.mag_sum - 2 * lam


# -----------------------------------------------------------------------------
# Best and runner-up
# -----------------------------------------------------------------------------
@dataclass
class Tracker:
    best: int = None
    best_index: int = -1
    runner: int = None
    runner_index: int = -1

    def offer(self, index, lam):
        if self.best is None or lam < self.best:
            self.runner = self.best
            self.runner_index = self.best_index
            self.best = lam
            self.best_index = index
            return True
        if self.runner is None or lam < self.runner:
            self.runner = lam
            self.runner_index = index
        return False

    @property
    def margin(self):
        return 0 if self.runner is None else self.runner - self.best


# -----------------------------------------------------------------------------
# Memories
# -----------------------------------------------------------------------------
class Memories:
    def __init__(self):
        self.generator = [[secded.GENERATOR.encode(0)] * 64 for _ in range(2)]
        self.pattern = [self.pattern_word([0, 0, 0, 0])] * 256

    @staticmethod
    def pattern_word(lanes):
        word = 0
        for q, lane in enumerate(lanes):
            word |= secded.PATTERN.encode(lane) << (secded.PATTERN.width * q)
        return word

    def write(self, memory, address, data):
        if memory == MEM_PATTERN:
            lanes = [(data >> (32 * q)) & 0xFFFFFF for q in range(4)]
            self.pattern[address] = self.pattern_word(lanes)
        else:
            self.generator[memory][address] = secded.GENERATOR.encode(data)

    def read(self, memory, address):
        if memory == MEM_PATTERN:
            lanes = [self.read_entry(4 * address + q) for q in range(4)]
            data = 0
            for q, lane in enumerate(lanes):
                data |= lane.data << (32 * q)
            corrected = any(lane.corrected for lane in lanes)
            uncorrectable = any(lane.uncorrectable for lane in lanes)
            return data, corrected, uncorrectable
        result = secded.GENERATOR.decode(self.generator[memory][address])
        return result.data, result.corrected, result.uncorrectable

    def flip(self, memory, address, bit):
        if memory == MEM_PATTERN:
            self.pattern[address] ^= 1 << bit
        else:
            self.generator[memory][address] ^= 1 << bit

    def read_row(self, slot, row):
        return secded.GENERATOR.decode(self.generator[slot][row])

    def read_entry(self, entry):
        word = self.pattern[entry // 4]
        lane = (word >> (secded.PATTERN.width * (entry % 4))) & ((1 << secded.PATTERN.width) - 1)
        return secded.PATTERN.decode(lane)


def ecc_event(memory, address, read):
    if not (read.corrected or read.uncorrectable):
        return None
    return EccEvent(
        memory=memory,
        address=address,
        syndrome=read.logged_syndrome,
        uncorrectable=read.uncorrectable,
    )


# -----------------------------------------------------------------------------
# One job
# -----------------------------------------------------------------------------
@dataclass
class Job:
    word: JobWord
    params: SlotParams
    mag_bits: int
    sat_limit: int
    cause: int = CAUSE_NONE
    soft: list = None


def load_generator(job, memories):
    rows = []
    events = []
    cause = CAUSE_NONE
    for row in range(job.params.k):
        read = memories.read_row(job.word.slot, row)
        rows.append(read.data)
        event = ecc_event(job.word.slot, row, read)
        if event:
            events.append(event)
        if read.uncorrectable:
            cause = CAUSE_CODE_MEM
    return rows, events, cause


def decode(job, memories):
    """Return the result and the committed ECC events of one admitted job."""
    word = job.word
    params = job.params
    events = []
    if job.cause == CAUSE_CONFIG:
        return error_result(word, CAUSE_CONFIG), events

    rows, events, load_cause = load_generator(job, memories)
    if job.cause != CAUSE_NONE:
        return error_result(word, job.cause), events
    if load_cause != CAUSE_NONE:
        return error_result(word, load_cause), events

    n, k, d = params.n, params.k, params.d
    symbols = split(job.soft, n)
    order = rank(symbols.mag, job.mag_bits)
    reduction = reduce(rows, n, k, order)
    if len(reduction.pivot_rows) < k:
        return error_result(word, CAUSE_RANK), events

    base = base_codeword(reduction, symbols.hd)
    window = window_rows(reduction, k)
    width = len(window)
    mrb = set(reduction.pivot_cols)

    # pattern reads up to the first uncorrectable entry
    masks = []
    reads = []
    uncorrectable_at = None
    for s in range(word.budget):
        read = memories.read_entry(params.base + s)
        reads.append(read)
        if read.uncorrectable:
            uncorrectable_at = s
            break
        masks.append(read.data & ((1 << width) - 1))

    lams, words = candidate_metrics(base, window, masks, symbols) if masks else ([], None)

    tracker = Tracker()
    certified = None
    trace = []
    for s, lam in enumerate(lams):
        lam = int(lam)
        new_best = tracker.offer(s, lam)
        trace.append((lam, new_best, tracker.best, tracker.runner))
        if not new_best or word.stop == STOP_OFF:
            continue
        if word.stop == STOP_BGWG:
            weight = bin(masks[s]).count("1")
            fired = bgwg_certifies(bits_value(words[s]), lam, weight, order, mrb, symbols, d, job.mag_bits)
        else:
            fired = gmd_certifies(lam, symbols, d)
        if fired:
            certified = s
            break

    # pattern events in pattern order, up to the last examined pattern
    last = certified if certified is not None else len(reads) - 1
    for s in range(last + 1):
        event = ecc_event(MEM_PATTERN, params.base + s, reads[s])
        if event:
            events.append(event)

    if certified is None and uncorrectable_at is not None:
        return error_result(word, CAUSE_PATTERN_MEM), events

    codeword = bits_value(words[tracker.best_index])
    stop_fired = certified is not None
    if symbols.saturated > job.sat_limit:
        outcome = OUTCOME_SATURATED
    elif stop_fired:
        outcome = OUTCOME_CERTIFIED
    else:
        outcome = OUTCOME_EXHAUSTED

    result = Result(
        tag=word.tag,
        slot=word.slot,
        outcome=outcome,
        stop_fired=stop_fired,
        no_runner=tracker.runner is None,
        patterns=(certified + 1) if stop_fired else word.budget,
        metric=tracker.best,
        margin=tracker.margin,
        saturated=symbols.saturated,
        message=codeword & ((1 << k) - 1),
        codeword=codeword,
        best_index=tracker.best_index,
        runner_index=tracker.runner_index,
        certified_index=-1 if certified is None else certified,
        trace=trace,
    )
    return result, events


# -----------------------------------------------------------------------------
# Exhaustive maximum likelihood
# -----------------------------------------------------------------------------
def ml_metrics(codebook, hd_bits, mag):
    """Metric of every codeword for every frame, codebook x frames."""
    hd_bits = np.asarray(hd_bits, dtype=np.int64)
    mag = np.asarray(mag, dtype=np.int64)
    constant = (hd_bits * mag).sum(axis=1)
    weights = mag * (1 - 2 * hd_bits)
    return constant[None, :] + np.asarray(codebook, dtype=np.int64) @ weights.T


def ml_decode(codebook, soft):
    """Index of the minimum-metric codeword per frame and whether it is unique."""
    soft = np.atleast_2d(np.asarray(soft, dtype=np.int64))
    hd_bits = (soft < 0).astype(np.int64)
    mag = np.minimum(np.abs(soft), MAG_MAX)
    metrics = ml_metrics(codebook, hd_bits, mag)
    best = metrics.argmin(axis=0)
    minimum = metrics.min(axis=0)
    unique = (metrics == minimum[None, :]).sum(axis=0) == 1
    return best, minimum, unique
