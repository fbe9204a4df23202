import pytest

from kpf_model.format import period_bits
from kpf_model.line import LanePlan, LineDriver, group_plans
from kpf_model.receiver import IdealReceiver, collect_streams
from kpf_model.tx import GroupConfig, TxGroup


def run(tx, plans, frames):
    cycles = frames * period_bits(tx.m) // 60 + max(p.delay for p in plans) + 10
    streams = collect_streams(LineDriver(plans), cycles)
    return IdealReceiver(tx.cfg).receive(streams)


def check_members(tx, received, minimum):
    assert sorted(received) == sorted(tx.blocks)
    for member, entries in received.items():
        instance = tx.instance_of(member)
        assert len(entries) >= minimum
        for entry in entries:
            frame = tx.frame_of_count(entry["phy"], entry["count"])
            assert entry["mfas"] == tx.mfas(frame)
            assert entry["phy"] * tx.cfg.k + entry["q"] == instance
            expected = [e[0] for e in tx.blocks[member][frame * tx.blocks_per_frame:
                                                        (frame + 1) * tx.blocks_per_frame]]
            assert entry["blocks"] == expected


@pytest.mark.parametrize("kind, nphy, base, m", [(0, 1, 5, 4), (1, 2, 0, 7), (2, 1, 4, 13),
                                                  (3, 1, 0, 5), (0, 8, 0, 4)])
def test_zero_skew(kind, nphy, base, m):
    tx = TxGroup(GroupConfig(0, kind, nphy, base, m, gid=0x21), kind * 10 + nphy).generate(4)
    check_members(tx, run(tx, group_plans(tx), 4), 4)


def test_impaired_lanes_across_phys():
    tx = TxGroup(GroupConfig(1, 1, 4, 0, 6, gid=3), 8, member_of={
        (p, q): 7 - (p * 2 + q) for p in range(4) for q in range(2)}).generate(6)
    plans = group_plans(tx, rng=2, shuffle=True, max_offset=59, max_delay=150,
                        gap_probability=0.15, seed=9)
    check_members(tx, run(tx, plans, 7), 4)


def test_large_m():
    tx = TxGroup(GroupConfig(0, 2, 1, 0, 255, gid=1), 4).generate(2)
    plans = group_plans(tx, rng=5, shuffle=True, max_offset=59)
    check_members(tx, run(tx, plans, 2), 1)


def test_prbs_lane_blocks_its_phy():
    tx = TxGroup(GroupConfig(0, 0, 2, 0, 4, gid=1), 6).generate(4)
    plans = group_plans(tx)
    plans[5] = LanePlan(physical=plans[5].physical, group=tx, lane=5, prbs=True, seed=3)
    received = run(tx, plans, 4)
    assert list(received) == [0]
    streams = collect_streams(LineDriver([plans[5]]), 4 * period_bits(4) // 60)
    assert IdealReceiver(tx.cfg).hunt(5, streams[5]) is None
