import pytest

from kpf_model.align import (
    LAG_LIMIT,
    MULTIFRAME_OH,
    WAIT_AFTER,
    WAIT_BEFORE,
    PlanTimeline,
    anchor_frames,
    candidates,
    enable_search,
    group_alignment,
    instance_lag,
    predict_alignment,
    sync_words,
)
from kpf_model.format import oh_block
from kpf_model.line import group_plans
from kpf_model.predict import SlotModel
from kpf_model.timing import instance_lag as plan_lag
from kpf_model.tx import GroupConfig, TxGroup


class Timeline:
    """Slots that take one block a cycle and rest 40 cycles at every frame."""

    blocks_per_frame = 160
    period = 200

    def __init__(self, delays, frames=40):
        self.delays = delays
        self.instances = range(len(delays))
        self.frames = frames

    def block_time(self, instance, index):
        frame, position = divmod(index, self.blocks_per_frame)
        return self.delays[instance] + frame * self.period + position

    def oh_time(self, instance, frame):
        return self.block_time(instance, frame * self.blocks_per_frame)


def pair(offset=0, delays=(0, 0), frames=30, kind=0):
    tx = TxGroup(GroupConfig(0, kind, 2, 0, 4, gid=7), 11).generate(frames)
    plans = group_plans(tx)
    size = tx.cfg.lanes_per_phy
    for plan in plans:
        plan.offset = offset
        plan.delay = delays[plan.lane // size]
    return tx, plans


# LANE LOCK AND ARMING
def test_multiframe_entry_matches_slot_model():
    model = SlotModel()
    for frame in range(8):
        model.oh(oh_block(40 + frame, 7, 0))
        if model.in_multiframe:
            break
    assert frame == MULTIFRAME_OH


@pytest.mark.parametrize("offset, anchor", [(0, 4), (1, 5), (10, 5), (59, 5)])
def test_anchor_before_the_lanes_start(offset, anchor):
    # the first marker is whole only at offset 0, and the lock takes two more
    tx, plans = pair(offset)
    assert anchor_frames(plans, tx) == {0: [anchor], 1: [anchor]}


def test_enable_during_sync_leaves_two_candidates():
    tx, plans = pair(offset=10)
    plan = plans[0]
    first, last = sync_words(plan, 2)
    assert candidates(plan, (first, first)) == [2]
    assert candidates(plan, (last, last + 8)) == [2, 3]
    assert candidates(plan, (last + 1, last + 9)) == [3]
    assert anchor_frames(plans, tx, (last, last))[0] == [6, 7]
    assert anchor_frames(plans, tx, (last + 1, last + 1))[0] == [7]


def test_late_phy_anchors_on_its_own_count():
    # PHY 1 locks at its frame 2 in cycle 902, when PHY 0 has seen frame 5 (cycle 868) and not 6
    tx, plans = pair(delays=(0, 554))
    assert anchor_frames(plans, tx) == {0: [7], 1: [4]}
    alignment = predict_alignment(plans, tx)
    assert alignment.targets == {15} and alignment.outputs == {15}
    assert plan_lag(plans, tx, 15) == LAG_LIMIT


def test_marker_near_the_commit_gives_both_anchors():
    tx, plans = pair(delays=(0, 0))
    low = anchor_frames(plans, tx)[0][0]
    for delay in range(0, 200):
        for plan in plans:
            plan.delay = delay if plan.lane >= 4 else 0
        anchors = anchor_frames(plans, tx)[0]
        assert anchors[0] >= low and len(anchors) <= 2
        if len(anchors) == 2:
            return
    pytest.fail("no PHY delay puts a marker of PHY 0 next to the commit")


# INSTANCE ALIGNMENT
def test_target_five_above_the_first_slot():
    timeline = Timeline((0, 50))
    alignment = group_alignment(timeline, {0: 0, 1: 0})
    assert alignment.targets == {3 + 5} and alignment.outputs == {8}
    assert instance_lag(timeline, 8) == 50


@pytest.mark.parametrize("delay, targets", [
    (190, {8}),
    (200 - WAIT_AFTER, {8, 9}),
    (200 + WAIT_BEFORE - 1, {8, 9}),
    (200 + WAIT_BEFORE, {9}),
])
def test_first_slot_block_near_the_end_of_wait(delay, targets):
    assert group_alignment(Timeline((0, delay)), {0: 0, 1: 0}).targets == targets


def test_first_slot_last_sets_its_own_target():
    alignment = group_alignment(Timeline((90, 0)), {0: 2, 1: 0})
    assert alignment.targets == {2 + MULTIFRAME_OH + 5}


def test_alarm_rearms_from_the_first_slot():
    timeline = Timeline((0, 700), frames=40)
    alignment = group_alignment(timeline, {0: 0, 1: 0})
    assert instance_lag(timeline, 10) > LAG_LIMIT
    targets = [attempt.target for attempt in alignment.attempts[0]]
    # the alarm comes in frame target + 3 of the first slot, which leads
    assert targets[:2] == [11, 19] and all(b - a == 8 for a, b in zip(targets, targets[1:]))
    assert alignment.outputs == {None}


def test_plan_timeline_lag_matches_timing():
    tx, plans = pair(offset=7, delays=(3, 480), kind=1)
    timeline = PlanTimeline(plans, tx)
    for frame in (10, 11, 12):
        assert instance_lag(timeline, frame) == plan_lag(plans, tx, frame)


def test_enable_search_takes_the_first_single_target():
    tx, plans = pair(delays=(0, 554))
    enable, alignment = enable_search(plans, tx, lambda a: a.target == 16, range(0, 1100), (-2, 16))
    assert alignment.targets == {16}
    for earlier in range(enable):
        assert predict_alignment(plans, tx, (earlier - 2, earlier + 16)).targets != {16}
