# =============================================================================
# secded.py : SECDED code of the generator and pattern memories
# =============================================================================

from dataclasses import dataclass

GEN_DATA_BITS = 128
GEN_CHECK_BITS = 8
PAT_DATA_BITS = 24
PAT_CHECK_BITS = 5


def hamming_positions(data_bits):
    positions = []
    value = 3
    while len(positions) < data_bits:
        if value & (value - 1):
            positions.append(value)
        value += 1
    return positions


def parity(value):
    return bin(value).count("1") & 1


@dataclass(frozen=True)
class ReadResult:
    data: int
    syndrome: int
    parity: int
    corrected: bool
    uncorrectable: bool
    check_bits: int

    @property
    def logged_syndrome(self):
        return (self.parity << self.check_bits) | self.syndrome


class Secded:
    def __init__(self, data_bits, check_bits):
        self.data_bits = data_bits
        self.check_bits = check_bits
        self.width = data_bits + check_bits + 1
        self.positions = hamming_positions(data_bits)
        self.data_of_position = {h: i for i, h in enumerate(self.positions)}

        # per check bit, mask of the data bits it covers
        self.check_masks = []
        for j in range(check_bits):
            mask = 0
            for i, h in enumerate(self.positions):
                if (h >> j) & 1:
                    mask |= 1 << i
            self.check_masks.append(mask)

    def check(self, data):
        value = 0
        for j, mask in enumerate(self.check_masks):
            value |= parity(data & mask) << j
        return value

    def encode(self, data):
        data &= (1 << self.data_bits) - 1
        check = self.check(data)
        overall = parity(data) ^ parity(check)
        return (
            data
            | (check << self.data_bits)
            | (overall << (self.data_bits + self.check_bits))
        )

    def decode(self, word):
        data = word & ((1 << self.data_bits) - 1)
        check = (word >> self.data_bits) & ((1 << self.check_bits) - 1)
        syndrome = check ^ self.check(data)
        flag = parity(word & ((1 << self.width) - 1))

        corrected = False
        uncorrectable = False
        if flag == 0 and syndrome != 0:
            uncorrectable = True
        elif flag == 1:
            if syndrome == 0 or (syndrome & (syndrome - 1)) == 0:
                corrected = True
            elif syndrome in self.data_of_position:
                corrected = True
                data ^= 1 << self.data_of_position[syndrome]
            else:
                uncorrectable = True

        return ReadResult(
            data=data,
            syndrome=syndrome,
            parity=flag,
            corrected=corrected,
            uncorrectable=uncorrectable,
            check_bits=self.check_bits,
        )


GENERATOR = Secded(GEN_DATA_BITS, GEN_CHECK_BITS)
PATTERN = Secded(PAT_DATA_BITS, PAT_CHECK_BITS)
