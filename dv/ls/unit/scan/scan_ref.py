# ============================================================================
# scan_ref.py : checkpoint stream, store words and CRC reference
# ============================================================================

import zlib
from collections import deque

WORD_BITS = 32
WORD_MASK = (1 << WORD_BITS) - 1
FRAME_CYCLES = 4
CRC_POLY_FULL = 0x104C11DB7


# ----------------------------------------------------------------------------
# Build constants
# ----------------------------------------------------------------------------
class Geometry:
    def __init__(self, chains, length, settle):
        self.chains = chains
        self.length = length
        self.settle = settle
        self.words = -(-chains * length // WORD_BITS)
        self.addr_bits = (self.words - 1).bit_length() if self.words > 1 else 0
        self.rate = max(1, chains // 4)
        self.pad = self.words * WORD_BITS - chains * length
        self.post = max(settle, 2)
        self.slice_mask = (1 << chains) - 1

    def bank_base(self, bank):
        return bank << self.addr_bits

    # cycles counted from the start cycle, which is cycle 0
    def capture_cycle(self, shift):
        return 1 + self.settle + FRAME_CYCLES * shift

    def pulse_cycle(self, shift):
        return self.capture_cycle(shift) + 3

    def done_cycle(self):
        return 1 + self.settle + FRAME_CYCLES * self.length + self.post

    # A word is written in the cycle after its last slice is taken and read
    # in the capture cycle of its first. A slice of 64 chains is two words.
    def write_cycles(self):
        if self.chains > WORD_BITS:
            return [self.capture_cycle(word // 2) + 1 + word % 2 for word in range(self.words)]
        last_slices = [min((word + 1) * WORD_BITS // self.chains, self.length) - 1 for word in range(self.words)]
        return [self.capture_cycle(shift) + 1 for shift in last_slices]

    def read_cycles(self):
        if self.chains > WORD_BITS:
            return [self.capture_cycle(word // 2) + word % 2 for word in range(self.words)]
        return [self.capture_cycle(word * WORD_BITS // self.chains) for word in range(self.words)]


# ----------------------------------------------------------------------------
# Stream, words and CRC
# ----------------------------------------------------------------------------
def stream_of_slices(slices, chains):
    """Bit k x chains + n of the stream is bit n of slice k."""
    stream = 0
    for shift, value in enumerate(slices):
        stream |= value << (shift * chains)
    return stream


def words_of_stream(stream, words):
    return [(stream >> (WORD_BITS * index)) & WORD_MASK for index in range(words)]


def slices_of_words(words, chains, length):
    """Slices that a restore gives to scan-in, with the pad dropped."""
    stream = 0
    for index, word in enumerate(words):
        stream |= word << (WORD_BITS * index)
    mask = (1 << chains) - 1
    return [(stream >> (shift * chains)) & mask for shift in range(length)]


def crc_of_words(words):
    """Reflected CRC-32 preset to ones without the final inversion, the
    complement of the IEEE CRC-32 of the words as little-endian bytes."""
    data = b"".join(word.to_bytes(4, "little") for word in words)
    return zlib.crc32(data) ^ WORD_MASK


def crc_of_stream(stream, bits):
    """The same CRC over the first bits of a stream, bit 0 first, as the
    remainder of a polynomial division. The reflected register holds the
    mirrored remainder, and the preset of all ones is its own mirror."""
    message = int(f"{stream & ((1 << bits) - 1):0{bits}b}"[::-1], 2)
    remainder = (message << WORD_BITS) ^ (WORD_MASK << bits)
    while remainder.bit_length() > WORD_BITS:
        remainder ^= CRC_POLY_FULL << (remainder.bit_length() - WORD_BITS - 1)
    return int(f"{remainder:032b}"[::-1], 2)


# ----------------------------------------------------------------------------
# Core scan chains
# ----------------------------------------------------------------------------
class Core:
    """Cell j of every chain is bit n of cells[j]. Scan-out is the last cell
    and a shift pulse moves scan-in into cell 0."""

    def __init__(self, geometry, cells):
        self.geometry = geometry
        self.cells = deque(cells)

    def scan_out(self):
        return self.cells[-1]

    def shift(self, scan_in):
        self.cells.pop()
        self.cells.appendleft(scan_in & self.geometry.slice_mask)

    def state(self):
        return list(self.cells)

    def stream_slices(self):
        """Slices that a checkpoint samples, slice k before pulse k."""
        return list(reversed(self.cells))
