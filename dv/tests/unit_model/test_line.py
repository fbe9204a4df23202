import numpy as np
import pytest

from kpf_model.format import WORD_MASK, marker, period_bits
from kpf_model.line import (
    LanePlan,
    LineDriver,
    group_plans,
    lane_lag,
    lane_lag_range,
    marker_cycle,
    prbs31,
    set_lane_lag,
)
from kpf_model.tx import GroupConfig, TxGroup


@pytest.fixture(scope="module")
def tx():
    return TxGroup(GroupConfig(0, kind=1, nphy=2, base=2, m=4, gid=7), 21).generate(6)


def lane_value(data, lane):
    return (data >> (60 * lane)) & WORD_MASK


def test_packing_matches_arrays(tx):
    plans = group_plans(tx, rng=1, shuffle=True, max_offset=59, max_delay=5,
                        gap_probability=0.2, seed=4)
    first = list(LineDriver(plans).cycle_values(300))
    data, valid = LineDriver(plans).chunk_arrays(300)
    for cycle, (value, valid_bits) in enumerate(first):
        for lane in range(32):
            assert (valid_bits >> lane) & 1 == valid[cycle, lane]
            assert lane_value(value, lane) == int(data[cycle, lane])


def test_offset_delay_and_idle_lanes(tx):
    stream, nbits = tx.lane_bits(3)
    plan = LanePlan(physical=9, group=tx, lane=3, offset=17, delay=4)
    cycles = list(LineDriver([plan]).cycle_values(20))
    assert all(valid == 1 << 9 for _, valid in cycles)
    for index in range(16):
        word = lane_value(cycles[4 + index][0], 9)
        assert word == (stream >> (17 + 60 * index)) & WORD_MASK
    assert all(lane_value(data, 0) == 0 for data, _ in cycles)


def test_gaps_do_not_consume_stream(tx):
    stream, nbits = tx.lane_bits(0)
    plan = LanePlan(physical=8, group=tx, lane=0, gap_probability=0.4, gap_seed=3)
    words = [lane_value(d, 8) for d, v in LineDriver([plan]).cycle_values(400) if v >> 8 & 1]
    assert 150 < len(words) < 330
    assert words == [(stream >> (60 * i)) & WORD_MASK for i in range(len(words))]


def test_shared_gap_seed_gives_shared_pattern(tx):
    plans = [LanePlan(physical=8 + lane, group=tx, lane=lane, gap_probability=0.3, gap_seed=5)
             for lane in range(4)]
    for _, valid in LineDriver(plans).cycle_values(200):
        assert valid >> 8 & 15 in (0, 15)


def test_bit_errors_flip_stream_bits(tx):
    stream, nbits = tx.lane_bits(2)
    plan = LanePlan(physical=10, group=tx, lane=2, offset=5, bit_errors=[5, 64, 700])
    words = [lane_value(d, 10) for d, _ in LineDriver([plan]).cycle_values(20)]
    flipped = stream ^ (1 << 5) ^ (1 << 64) ^ (1 << 700)
    assert words == [(flipped >> (5 + 60 * i)) & WORD_MASK for i in range(20)]


def test_prbs31_matches_register():
    state, reference = 0x7FFF_FFFF, []
    for _ in range(5000):
        bit = ((state >> 30) ^ (state >> 27)) & 1
        reference.append(bit)
        state = ((state << 1) | bit) & 0x7FFF_FFFF
    bits = prbs31(5031 + 31)
    # the register above emits the bit that enters at position 31 and later
    assert list(bits[31:5031]) == reference
    assert np.array_equal(bits[62:], bits[31:-31] ^ bits[34:-28])


def test_prbs_lane_has_no_marker(tx):
    plan = LanePlan(physical=12, group=tx, lane=0, prbs=True, seed=2)
    driver = LineDriver([plan])
    words = driver.words(12)
    assert len(words) == -(-6 * period_bits(4) // 60)
    sync_low = marker(0, 0) & WORD_MASK
    assert sync_low not in set(int(w) for w in words)


@pytest.mark.parametrize("lag", [0, 1, 126, 128, 129])
def test_set_lane_lag(tx, lag):
    plans = group_plans(tx, rng=lag, max_offset=59, seed=lag)
    set_lane_lag(plans, tx, 1, lag, rng=lag, base_delay=3)
    assert lane_lag_range(plans, tx, 1) == (lag, lag)
    # measure on the driven words: find the cycle that carries marker bit 59
    driver = LineDriver(plans)
    data, valid = driver.chunk_arrays(700)
    times = []
    for plan in plans:
        if plan.lane // 8 != 1:
            continue
        cycle = marker_cycle(plan, 2)
        bit = 2 * period_bits(4) + 59 - plan.offset - 60 * (cycle - plan.delay)
        assert 0 <= bit < 60
        stream = tx.lane_array(plan.lane)
        assert (int(data[cycle, plan.physical]) >> bit) & 1 == stream[2 * period_bits(4) + 59]
        times.append(cycle)
    assert max(times) - min(times) == lag == lane_lag(plans, tx, 1, 2)


def test_stalls_and_resumed_iteration(tx):
    stream, nbits = tx.lane_bits(1)
    plan = LanePlan(physical=9, group=tx, lane=1, stalls=[(10, 64), (3000, 5)])
    driver = LineDriver([plan])
    first = list(driver.cycle_values(50))
    rest = list(driver.cycle_values(2950)) + list(driver.cycle_values(100))
    cycles = first + rest
    assert driver.cycle == 3100
    valid = [v >> 9 & 1 for _, v in cycles]
    assert valid[10:74] == [0] * 64 and valid[3000:3005] == [0] * 5
    assert sum(valid[:74]) == 10 and valid[74] == 1
    words = [lane_value(d, 9) for d, v in cycles if v >> 9 & 1]
    assert words[:40] == [(stream >> (60 * i)) & WORD_MASK for i in range(40)]
