import numpy as np
import pytest

from kpf_model.format import (
    FAW,
    MARKER_BITS,
    bits_to_int,
    marker,
    oh_fields,
    period_bits,
)
from kpf_model.tx import GroupConfig, TxGroup


def instance_symbols(tx, instance, frame):
    bits = tx.instance_frame_bits(instance, frame)
    return bits.reshape(-1, 10) @ (1 << np.arange(10))


def lane_payload_symbols(tx, lane, frame):
    bits = tx.lane_array(lane)
    start = frame * period_bits(tx.m) + MARKER_BITS
    return bits[start:start + 10 * 257 * tx.m].reshape(-1, 10) @ (1 << np.arange(10))


def test_200g_striping_example():
    tx = TxGroup(GroupConfig(0, kind=1, nphy=1, base=0, m=4, gid=1), 5).generate(1)
    lanes = {lane: list(lane_payload_symbols(tx, lane, 0)) for lane in range(8)}
    for q, expected in ((0, [0, 2, 4, 6, 0, 2]), (1, [1, 3, 5, 7, 1, 3])):
        symbols = instance_symbols(tx, q, 0)
        for n, lane in enumerate(expected):
            assert lanes[lane][n // 4] == symbols[n]
    instance1 = instance_symbols(tx, 1, 0)
    assert lanes[5][:3] == [instance1[2], instance1[6], instance1[10]]


@pytest.mark.parametrize("kind", range(4))
def test_phy_symbol_dealing(kind):
    # deal the PHY symbol stream by the general rule and compare with the model's lanes
    tx = TxGroup(GroupConfig(0, kind=kind, nphy=1, base=0, m=4, gid=1), kind).generate(2)
    k, size = tx.cfg.k, tx.cfg.lanes_per_phy
    for frame in range(2):
        streams = [instance_symbols(tx, q, frame) for q in range(k)]
        phy = np.empty(k * len(streams[0]), dtype=np.int64)
        for q in range(k):
            phy[q::k] = streams[q]
        for lane in range(size):
            assert np.array_equal(phy[lane::size], lane_payload_symbols(tx, lane, frame))


def test_lane_markers_and_counts():
    tx = TxGroup(GroupConfig(0, kind=1, nphy=2, base=0, m=5, gid=9), 1, start_count=[250, 7])
    tx.generate(8)
    for lane in range(16):
        value, nbits = tx.lane_bits(lane)
        assert nbits == 8 * period_bits(5)
        phy = lane // 8
        for frame in range(8):
            found = (value >> (frame * period_bits(5))) & ((1 << MARKER_BITS) - 1)
            assert found == marker(lane, ([250, 7][phy] + frame) & 255)


def test_oh_blocks_and_multiframe():
    member_of = {(0, 0): 1, (0, 1): 0}
    tx = TxGroup(GroupConfig(0, kind=1, nphy=1, base=2, m=4, gid=0x33), 2,
                 member_of=member_of, start_mfas=253, rsvd=0xABCD << 10)
    tx.generate(5)
    for member in (0, 1):
        entries = tx.blocks[member]
        assert len(entries) == 5 * 160
        for frame in range(5):
            block, is_oh, index, mfas = entries[frame * 160]
            assert (is_oh, index, mfas) == (True, frame, (253 + frame) & 255)
            fields = oh_fields(block)
            assert fields == dict(faw=FAW, mfas=mfas, gid=0x33, mid=member,
                                  rsvd32=(0xABCD << 10) & 0xFFFF_FFFF, crc_ok=True)
            assert not entries[frame * 160 + 1][1]
            assert all(e[0] >> 257 == 0 for e in entries[frame * 160:frame * 160 + 160])
    assert tx.instance_of(1) == 0 and tx.instance_of(0) == 1


def test_oh_overrides():
    tx = TxGroup(GroupConfig(0, kind=0, nphy=1, base=0, m=4, gid=3), 3, start_mfas=0)
    tx.overrides[(0, 1)] = dict(crc_error=True)
    tx.overrides[(0, 2)] = dict(faw=0, mid=6)
    tx.generate(3)
    assert oh_fields(tx.blocks[0][0][0])["crc_ok"]
    assert not oh_fields(tx.blocks[0][160][0])["crc_ok"]
    fields = oh_fields(tx.blocks[0][320][0])
    assert (fields["faw"], fields["mid"], fields["crc_ok"]) == (0, 6, True)


def test_generate_is_incremental_and_seeded():
    cfg = GroupConfig(1, kind=2, nphy=1, base=4, m=4, gid=1)
    first = TxGroup(cfg, 11, start_mfas=0, start_count=0).generate(2).generate(1)
    second = TxGroup(cfg, 11, start_mfas=0, start_count=0).generate(3)
    assert first.blocks[3][:] == second.blocks[3][:]
    assert bits_to_int(first.lane_array(9)) == second.lane_bits(9)[0]


def test_group_config():
    cfg = GroupConfig(2, kind=1, nphy=3, base=2, m=200, gid=0x5A)
    assert (cfg.k, cfg.instances, cfg.lanes, list(cfg.slices)) == (2, 6, 24, [2, 3, 4, 5, 6, 7])
    assert cfg.valid()
    assert GroupConfig.from_register(2, cfg.register) == cfg
    assert cfg.register == 0x5AC8_0233
    assert not GroupConfig(0, kind=1, nphy=1, base=1, m=4, gid=0).valid()
    assert not GroupConfig(0, kind=3, nphy=2, base=0, m=4, gid=0).valid()
    assert cfg.lane_position(13) == (1, 1, 2)
    assert cfg.lane_of(1, 1, 2) == 13
