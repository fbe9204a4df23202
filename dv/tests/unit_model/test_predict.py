import random

import pytest

from kpf_model.format import oh_block, period_bits
from kpf_model.line import LineDriver, group_plans
from kpf_model.predict import FrameTimer, Predictor, SlotModel, expected_port_blocks
from kpf_model.receiver import IdealReceiver, collect_streams
from kpf_model.tx import GroupConfig, TxGroup


def feed(model, mfas_values, **fields):
    for mfas in mfas_values:
        model.oh(oh_block(mfas, fields.get("gid", 4), fields.get("mid", 1),
                          faw=fields.get("faw", 0x3E5A_C17B), crc=fields.get("crc")),
                 fields.get("err", False))
    return model


# SLOT STATE MACHINES
def test_frame_and_multiframe_entry():
    model = feed(SlotModel(), [10])
    assert not model.in_frame
    feed(model, [11])
    assert model.in_frame and not model.in_multiframe
    feed(model, [12])
    assert not model.in_multiframe
    feed(model, [13])
    assert model.in_multiframe and model.expected_mfas == 13
    assert model.slot_status & 0xFF03 == 0x0D03
    assert model.slot_oh == 13 | 4 << 8 | 1 << 16 | 1 << 31


def test_frame_loss_needs_five_bad_faws():
    model = feed(SlotModel(), range(4))
    feed(model, range(4, 8), faw=0)
    feed(model, [8])
    feed(model, range(9, 13), faw=0)
    assert model.in_frame and model.in_multiframe
    feed(model, [13], faw=0)
    assert not model.in_frame and not model.in_multiframe


def test_errored_blocks_are_skipped():
    model = feed(SlotModel(), range(4))
    feed(model, range(4, 20), faw=0, err=True)
    assert model.in_multiframe and model.expected_mfas == 19
    assert model.crc_errors == 0 and model.captured["mfas"] == 3
    feed(model, [20])
    assert model.misses == 0


def test_crc_errors_count_and_hold_capture():
    model = feed(SlotModel(), range(4))
    feed(model, range(4, 10), crc=0)
    assert model.crc_errors == 6 and model.captured["mfas"] == 3
    assert model.in_multiframe and model.expected_mfas == 9


def test_multiframe_loss_needs_five_misses():
    model = feed(SlotModel(), range(4))
    feed(model, [50, 51, 52, 53])
    feed(model, [8])
    feed(model, [60, 61, 62, 63])
    assert model.in_multiframe
    feed(model, [64])
    assert model.in_frame and not model.in_multiframe
    feed(model, [65])
    assert not model.in_multiframe
    feed(model, [66])
    assert model.in_multiframe and model.expected_mfas == 66


def test_multiframe_entry_needs_consecutive_mfas():
    model = feed(SlotModel(), [0, 1, 5, 7, 9])
    assert model.in_frame and not model.in_multiframe
    feed(model, [11], crc=1)
    feed(model, [12])
    assert not model.in_multiframe
    feed(model, [13])
    assert model.in_multiframe


def test_loss_of_frame_ticks():
    model = SlotModel()
    model.tick(2)
    assert not model.lof
    model.tick()
    assert model.lof and model.lom and model.lof_events == 1
    feed(model, range(4))
    model.tick(2)
    assert model.lof and model.lom
    model.tick()
    assert not model.lof and not model.lom
    model.teardown()
    model.tick(3)
    assert model.lof and model.lof_events == 2


def test_frame_timer():
    timer = FrameTimer(4)
    ticks = [timer.advance() for _ in range(1040 * 3)]
    assert sum(ticks) == 18
    assert ticks.index(1) == 173


# EXPECTED PORT STREAMS
@pytest.fixture(scope="module")
def group():
    tx = TxGroup(GroupConfig(0, 1, 2, 4, 4, gid=9), 5, start_mfas=250).generate(6)
    plans = group_plans(tx, rng=4, shuffle=True, max_offset=59)
    rng = random.Random(8)
    for plan in plans:
        plan.bit_errors = sorted(rng.sample(range(6 * period_bits(4)), 40))
    return tx, plans


def test_bit_errors_reach_predicted_blocks(group):
    tx, plans = group
    streams = collect_streams(LineDriver(plans), 6 * period_bits(4) // 60 + 5)
    received = IdealReceiver(tx.cfg, max_marker_errors=40).receive(streams)
    ports = expected_port_blocks(tx, plans)
    assert sorted(ports) == [4, 5, 6, 7]
    differ = 0
    for member, entries in received.items():
        stream = ports[4 + member]
        for entry in entries:
            frame = tx.frame_of_count(entry["phy"], entry["count"])
            expected = stream[frame * 160:(frame + 1) * 160]
            assert [e[0] for e in expected] == entry["blocks"]
            assert [e[1] for e in expected] == [True] + [False] * 159
            differ += sum(e[0] != b[0] for e, b in zip(expected, tx.blocks[member][frame * 160:]))
    assert differ > 100


def test_align_start(group):
    tx, plans = group
    predictor = Predictor(tx, plans)
    ports = predictor.expected_port_blocks()
    first = {port: ports[port][3 * 160] for port in ports}
    assert predictor.align_start(first) == 3
    assert predictor.block_index(3) == 480
    with pytest.raises(ValueError):
        predictor.align_start({4: first[4]})
    mixed = {**first, 5: ports[5][2 * 160]}
    with pytest.raises(ValueError):
        predictor.align_start(mixed)
    late = predictor.expected_port_blocks(start_frame=2)
    assert late[6][0] == ports[6][320]
    assert late[6][0][3] == tx.mfas(2) == 252


def test_port_mapping_follows_member():
    member_of = {(0, 0): 2, (0, 1): 0, (1, 0): 3, (1, 1): 1}
    tx = TxGroup(GroupConfig(0, 1, 2, 0, 4, gid=1), 1, member_of=member_of).generate(1)
    ports = expected_port_blocks(tx)
    for (p, q), member in member_of.items():
        assert ports[member][5][0] == tx.block(2 * p + q, 0, 5)


def test_slot_model_from_stream():
    tx = TxGroup(GroupConfig(0, 0, 1, 0, 4, gid=1), 1, start_mfas=0)
    tx.overrides[(0, 6)] = dict(crc_error=True)
    tx.generate(9)
    model = Predictor(tx).slot_model(0, 0)
    assert model.in_multiframe and model.crc_errors == 1
    assert model.slot_oh & 0xFF == 8 and model.expected_mfas == 8
    assert Predictor(tx).port_counts(0, 1, 3) == (320, 0)
