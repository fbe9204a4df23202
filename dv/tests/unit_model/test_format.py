import binascii
import math
import random

import pytest

from kpf_model.format import (
    FAW,
    SYNC,
    blocks_per_frame,
    crc16,
    lane_words,
    lanes_per_phy,
    marker,
    marker_bit_errors,
    marker_check,
    oh_block,
    oh_crc,
    oh_fields,
    period_symbols,
    symbols,
)

# WORKED EXAMPLES
MARKERS = [
    (2, 0x11, 0x5A_C396_EEFD_1102_C2F0_35A9_6E1B_4D87),
    (31, 0xFF, 0x5A_C396_00E0_FF1F_C2F0_35A9_6E1B_4D87),
    (0, 0x00, 0x5A_C396_FFFF_0000_C2F0_35A9_6E1B_4D87),
]

OH_BLOCKS = [
    (0x00, 0x05, 0, 0x38D3, 0x1_9638, 0x0000_0500_3E5A_C17B),
    (0x7F, 0x05, 1, 0xE47E, 0x0_FC4E, 0x0001_057F_3E5A_C17B),
    (0xFF, 0x2A, 7, 0xB811, 0x1_103A, 0x0007_2AFF_3E5A_C17B),
]


@pytest.mark.parametrize("lane, count, value", MARKERS)
def test_marker_table(lane, count, value):
    assert marker(lane, count) == value
    assert marker_check(value) == (True, lane, count)
    assert marker_bit_errors(value, lane, count) == 0


def test_marker_symbols_and_words():
    value = marker(2, 0x11)
    assert symbols(value, 12) == [0x187, 0x2D3, 0x2E1, 0x2A5, 0x035, 0x0BC,
                                  0x02C, 0x044, 0x2FD, 0x1BB, 0x039, 0x16B]
    assert lane_words(value, 120) == [0x2F0_35A9_6E1B_4D87, 0x5AC_396E_EFD1_102C]


def test_marker_check_rules():
    good = marker(7, 0x42)
    assert marker_check(good ^ (1 << 80))[0] is False
    assert marker_check(good ^ (1 << 95))[0] is False
    assert marker_check(good ^ (1 << 3))[0] is True
    high_lane = good & ~(0xFF << 64 | 0xFF << 80) | 40 << 64 | (40 ^ 0xFF) << 80
    assert marker_check(high_lane) == (False, 40, 0x42)
    assert marker_bit_errors(good ^ 0b1011 << 100, 7, 0x42) == 3
    assert marker(7, 0x42) & ((1 << 64) - 1) == SYNC


@pytest.mark.parametrize("mfas, gid, mid, crc, top, bottom", OH_BLOCKS)
def test_oh_block_table(mfas, gid, mid, crc, top, bottom):
    block = oh_block(mfas, gid, mid)
    assert block == top << 240 | bottom
    assert oh_crc(block) == crc
    assert crc16(block) == crc
    assert oh_fields(block) == dict(faw=FAW, mfas=mfas, gid=gid, mid=mid, rsvd32=0, crc_ok=True)


def test_oh_reserved_example():
    block = oh_block(0x01, 0x03, 2, rsvd=0xDEAD_BEEF)
    assert oh_crc(block) == 0x0889
    assert oh_fields(block)["rsvd32"] == 0xDEAD_BEEF


# CRC
def test_crc_matches_byte_implementation():
    # on whole bytes the bit order of the format equals the usual MSB-first CCITT
    rng = random.Random(1)
    for _ in range(50):
        data = rng.randbytes(30)
        value = int.from_bytes(bytes(int(f"{b:08b}"[::-1], 2) for b in data), "little")
        assert crc16(value, 240) == binascii.crc_hqx(data, 0xFFFF)


def test_crc_detects_every_single_and_double_bit_error():
    block = oh_block(0x5C, 0x11, 3, rsvd=random.Random(2).getrandbits(185))
    for bit in range(257):
        assert not oh_fields(block ^ (1 << bit))["crc_ok"]
    rng = random.Random(3)
    for _ in range(500):
        first, second = rng.sample(range(257), 2)
        assert not oh_fields(block ^ (1 << first) ^ (1 << second))["crc_ok"]


def test_crc_covers_reserved_bits():
    assert oh_crc(oh_block(1, 2, 3, rsvd=1 << 184)) != oh_crc(oh_block(1, 2, 3))
    block = oh_block(1, 2, 3) ^ (1 << 240)
    assert not oh_fields(block)["crc_ok"]


def test_crc_field_override():
    block = oh_block(9, 9, 1, crc=0x1234)
    assert oh_crc(block) == 0x1234
    assert not oh_fields(block)["crc_ok"]


# GEOMETRY
def test_period_and_frame_sizes():
    assert period_symbols(4) == 1040
    assert period_symbols(255) == 65_547
    for m in range(4, 256):
        assert 1028 * m * 10 == blocks_per_frame(m) * 257
        assert 4 * (period_symbols(m) - 12) == 1028 * m
    assert [lanes_per_phy(kind) for kind in range(4)] == [4, 8, 16, 32]


def test_marker_word_position_cycle():
    # P mod 6 equals 5m mod 6, so every word position is visited only when m is prime to 6
    for m in range(4, 256):
        positions = {(f * period_symbols(m)) % 6 for f in range(6)}
        assert len(positions) == 6 // math.gcd(m, 6)
    assert period_symbols(6) % 6 == 0
