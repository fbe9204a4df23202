from dataclasses import dataclass

import numpy as np

# LINE CONSTANTS
SYMBOL_BITS = 10
WORD_BITS = 60
WORD_SYMBOLS = 6
MARKER_SYMBOLS = 12
MARKER_BITS = 120
BLOCK_BITS = 257
WORD_MASK = (1 << WORD_BITS) - 1
BLOCK_MASK = (1 << BLOCK_BITS) - 1

SYNC = 0xC2F0_35A9_6E1B_4D87
PAD = 0x5A_C396
FAW = 0x3E5A_C17B
CRC_POLY = 0x1021
CRC_INIT = 0xFFFF

# MARKER FIELDS (start, width)
SYNC_FIELD = (0, 64)
LANE_FIELD = (64, 8)
COUNT_FIELD = (72, 8)
LANE_CHK_FIELD = (80, 8)
COUNT_CHK_FIELD = (88, 8)
PAD_FIELD = (96, 24)

# OH BLOCK FIELDS (start, width)
FAW_FIELD = (0, 32)
MFAS_FIELD = (32, 8)
GID_FIELD = (40, 8)
MID_FIELD = (48, 8)
RSVD_FIELD = (56, 185)
RSVD_CAPTURE_FIELD = (56, 32)
CRC_FIELD = (241, 16)
CRC_COVER_BITS = 241


@dataclass(frozen=True)
class Kind:
    code: int
    name: str
    k: int
    lanes: int


KINDS = {
    0: Kind(0, "100G", 1, 4),
    1: Kind(1, "200G", 2, 8),
    2: Kind(2, "400G", 4, 16),
    3: Kind(3, "800G", 8, 32),
}

KIND_K = {code: kind.k for code, kind in KINDS.items()}


def lanes_per_phy(kind):
    return KINDS[kind].lanes


def period_symbols(m):
    return 257 * m + MARKER_SYMBOLS


def period_bits(m):
    return SYMBOL_BITS * period_symbols(m)


def payload_symbols(m):
    return 257 * m


def blocks_per_frame(m):
    return 40 * m


def field(value, spec):
    start, width = spec
    return (value >> start) & ((1 << width) - 1)


def put(value, spec):
    start, width = spec
    return (value & ((1 << width) - 1)) << start


# MARKER
def marker(lane, count):
    return (
        put(SYNC, SYNC_FIELD)
        | put(lane, LANE_FIELD)
        | put(count, COUNT_FIELD)
        | put(lane ^ 0xFF, LANE_CHK_FIELD)
        | put(count ^ 0xFF, COUNT_CHK_FIELD)
        | put(PAD, PAD_FIELD)
    )


def marker_check(value):
    lane = field(value, LANE_FIELD)
    count = field(value, COUNT_FIELD)
    ok = (
        field(value, LANE_CHK_FIELD) == lane ^ 0xFF
        and field(value, COUNT_CHK_FIELD) == count ^ 0xFF
        and lane < 32
    )
    return ok, lane, count


def marker_bit_errors(value, lane, count):
    return (value ^ marker(lane, count)).bit_count()


# CRC AND OH BLOCK
def crc16(bits, nbits=CRC_COVER_BITS):
    crc = CRC_INIT
    for i in range(nbits):
        feedback = (crc >> 15) ^ ((bits >> i) & 1)
        crc = (crc << 1) & 0xFFFF
        if feedback:
            crc ^= CRC_POLY
    return crc


def reverse16(value):
    return int(f"{value & 0xFFFF:016b}"[::-1], 2)


def oh_block(mfas, gid, mid, rsvd=0, faw=FAW, crc=None):
    block = (
        put(faw, FAW_FIELD)
        | put(mfas, MFAS_FIELD)
        | put(gid, GID_FIELD)
        | put(mid, MID_FIELD)
        | put(rsvd, RSVD_FIELD)
    )
    if crc is None:
        crc = crc16(block)
    return block | put(reverse16(crc), CRC_FIELD)


def oh_crc(block):
    return reverse16(field(block, CRC_FIELD))


def oh_fields(block):
    return dict(
        faw=field(block, FAW_FIELD),
        mfas=field(block, MFAS_FIELD),
        gid=field(block, GID_FIELD),
        mid=field(block, MID_FIELD),
        rsvd32=field(block, RSVD_CAPTURE_FIELD),
        crc_ok=crc16(block) == oh_crc(block),
    )


# BIT VECTORS
def symbols(value, count):
    return [(value >> (SYMBOL_BITS * j)) & 0x3FF for j in range(count)]


def int_to_bits(value, nbits):
    raw = np.frombuffer(value.to_bytes((nbits + 7) // 8, "little"), dtype=np.uint8)
    return np.unpackbits(raw, bitorder="little")[:nbits].copy()


def bits_to_int(bits):
    return int.from_bytes(np.packbits(bits, bitorder="little").tobytes(), "little")


def bits_to_words(bits, width=WORD_BITS):
    count = -(-len(bits) // width)
    padded = np.zeros((count, 64), dtype=np.uint8)
    flat = np.zeros(count * width, dtype=np.uint8)
    flat[: len(bits)] = bits
    padded[:, :width] = flat.reshape(count, width)
    return np.packbits(padded, axis=1, bitorder="little").view("<u8").reshape(count)


def words_to_bits(words, width=WORD_BITS):
    raw = np.asarray(words, dtype="<u8").view(np.uint8).reshape(-1, 8)
    return np.unpackbits(raw, axis=1, bitorder="little")[:, :width].reshape(-1)


def lane_words(stream, nbits, offset=0):
    return [int(w) for w in bits_to_words(int_to_bits(stream, nbits)[offset:])]
