import pytest

from kpf_model.line import LineDriver, group_plans
from kpf_model.timing import (
    block_input_cycle,
    block_last_bit,
    block_time,
    instance_lag,
    latency,
    target_frame,
)
from kpf_model.tx import GroupConfig, TxGroup


@pytest.fixture(scope="module")
def tx():
    return TxGroup(GroupConfig(0, 1, 2, 0, 4, gid=2), 3, start_mfas=100).generate(8)


def test_last_bit_location(tx):
    arrays = tx.lane_arrays()
    for instance in range(4):
        for frame, position in ((0, 0), (1, 7), (3, 159), (5, 80)):
            lane, bit = block_last_bit(tx, instance, frame, position)
            assert arrays[lane][bit] == tx.block(instance, frame, position) >> 256


def test_input_cycle_holds_last_bit(tx):
    plans = group_plans(tx, rng=6, shuffle=True, max_offset=59, max_delay=40,
                        gap_probability=0.1, seed=2)
    driver = LineDriver(plans)
    data, valid = driver.chunk_arrays(1800)
    for instance in range(4):
        for frame, position in ((1, 0), (2, 33), (4, 159)):
            lane, bit = block_last_bit(tx, instance, frame, position)
            plan = next(p for p in plans if p.lane == lane)
            cycle = block_input_cycle(plans, tx, instance, frame, position, driver=driver)
            word = int(data[cycle, plan.physical])
            within = (bit - plan.offset) % 60
            assert valid[cycle, plan.physical] == 1
            assert (word >> within) & 1 == tx.block(instance, frame, position) >> 256
            if plan.gap_probability == 0:
                assert cycle == block_input_cycle(plans, tx, instance, frame, position)
    assert latency(500, 400, 16) == 84


def test_block_time_uses_latest_lane(tx):
    plans = group_plans(tx)
    for plan in plans:
        if plan.lane == 3:
            plan.delay = 9
    assert block_time(plans, tx, 0, 2, 5) == block_input_cycle(plans, tx, 0, 2, 5) + 9
    assert block_time(plans, tx, 2, 2, 5) == block_input_cycle(plans, tx, 2, 2, 5)


@pytest.mark.parametrize("delay", [0, 1, 100, 495, 560])
def test_instance_lag(tx, delay):
    plans = group_plans(tx)
    for plan in plans:
        if plan.lane >= 8:
            plan.delay = delay
    frame = target_frame(tx, 103)
    assert frame == 3
    lag = instance_lag(plans, tx, frame)
    # an instance moves 240 bits in a cycle, less the marker share of every period
    assert lag <= -(-delay * 240 // 257)
    assert abs(lag - delay * 6 * 160 / 1040) <= 3
    if delay == 495:
        assert lag <= 463


def test_instance_lag_is_monotonic(tx):
    plans = group_plans(tx)
    lags = []
    for delay in range(540, 580):
        for plan in plans:
            if plan.lane < 8:
                plan.delay = delay
        lags.append(instance_lag(plans, tx, 3))
    assert lags == sorted(lags) and lags[0] <= 512 < lags[-1]
