import random
from types import SimpleNamespace

import numpy as np
import pytest

from kpf_model.pcd_code import PcdCode, decode_block, pack_input_beats, pack_output_beats, soft_from_bits
from kpf_model.pcd_predict import IDLE_OUTPUT, PcdPredictor
from kpf_model.reset_sync import ResetSync

BEATS = 64
OUTPUT_BEATS = 60


def quick_result(soft, alpha, beta):
    """A quick stand-in for the decoder in the timing tests, which returns the hard decisions and flags any 1."""
    info = (np.asarray(soft)[:120, :120] >> 3).astype(np.uint8)
    return SimpleNamespace(info=info, uncorr=bool(info.any()), corrected=int(soft[0, 0]))


def timing_model():
    return PcdPredictor(decoder=quick_result)


def tagged_beats(tag):
    """64 input beats of a block whose soft value at row 0, column 0 is tag."""
    return [tag if beat == 0 else 0 for beat in range(BEATS)]


class Feed:
    """Steps a predictor from edge 0 on, with EN high and beats placed at chosen edges."""

    def __init__(self, model):
        self.model = model
        self.plan = {}                   # edge -> (start, data)
        self.outputs = {}
        self.events = {}

    def block(self, first_edge, data=None, gaps=()):
        """Place a block's beats from first_edge on, with an idle edge after each beat listed in gaps."""
        data = data or tagged_beats(0)
        edge = first_edge
        for beat, value in enumerate(data):
            self.plan[edge] = (int(beat == 0), value)
            edge += 1 + (beat in gaps)
        return edge - 1

    def run(self, edges, en=lambda edge: 1):
        model = self.model
        for _ in range(edges):
            edge = model.edge + 1
            start, data = self.plan.get(edge, (0, 0))
            self.outputs[edge] = model.step(int(edge in self.plan), start, data, en(edge))
            if model.events:
                self.events[edge] = model.events
        return self


def full_rate_after(delay, blocks=12, first=1):
    """Block 0 from edge `first`, block 1 ending `delay` edges late, then blocks back to back."""
    feed = Feed(timing_model())
    last = feed.block(first)
    last = feed.block(last + 1 + delay)
    for _ in range(blocks - 2):
        last = feed.block(last + 1)
    return feed.run(last + 900)


# SCHEDULE
def test_full_rate_waits_seven_edges():
    feed = full_rate_after(0, blocks=8)
    blocks = feed.model.blocks
    assert [block.last_edge for block in blocks] == [64 * (n + 1) for n in range(8)]
    assert [block.load_edge for block in blocks] == [64 * n + 72 for n in range(8)]
    assert [block.first_edge for block in blocks] == [64 * n + 272 for n in range(8)]
    assert {block.latency for block in blocks} == {208}


def test_burst_eight_late_reaches_the_wait_bound():
    blocks = full_rate_after(8, blocks=7).model.blocks
    assert [block.last_edge for block in blocks] == [64, 136, 200, 264, 328, 392, 456]
    assert [block.load_edge for block in blocks] == [72, 152, 208, 288, 344, 400, 480]
    assert [block.array for block in blocks] == [0, 1, 2, 0, 1, 2, 0]
    assert [block.first_edge for block in blocks] == [272, 352, 412, 488, 548, 608, 680]
    assert max(block.wait for block in blocks) == 24


@pytest.mark.parametrize("delay", [1, 8, 16])
def test_burst_starts(delay):
    model = full_rate_after(delay, blocks=40).model
    blocks = model.blocks
    assert len(blocks) == 40 and all(block.first_edge is not None for block in blocks)
    assert all(1 <= block.wait <= 24 for block in blocks)
    assert all(block.latency <= 232 for block in blocks)
    firsts = [block.first_edge for block in blocks]
    assert all(later - earlier >= OUTPUT_BEATS for earlier, later in zip(firsts, firsts[1:]))
    assert not model.overflows


def test_wait_bound_over_arrival_patterns():
    # Every phase of block 0 against the load grid, and blocks that end 64
    # to 90 edges apart, drawn.
    rng = random.Random(4711)
    worst_wait = worst_latency = 0
    for first in range(1, 25):
        for _ in range(6):
            feed = Feed(timing_model())
            last = feed.block(first)
            for _ in range(15):
                last = feed.block(last + 1 + rng.choice([0, 0, 1, 2, 5, 8, 9, 16, 17, 24, 26]))
            model = feed.run(last + 700).model
            assert not model.overflows
            assert all(block.wait is not None and 1 <= block.wait <= 24 for block in model.blocks)
            worst_wait = max(worst_wait, max(block.wait for block in model.blocks))
            worst_latency = max(worst_latency, max(block.latency for block in model.blocks))
    assert worst_wait == 24
    assert worst_latency <= 232


def test_last_beat_at_a_load_edge_waits():
    feed = Feed(timing_model())
    feed.block(1, gaps=(10,))
    model = feed.run(400).model
    block = model.blocks[0]
    assert block.last_edge == 65 and block.load_edge == 72
    feed = Feed(timing_model())
    feed.block(9)
    block = feed.run(400).model.blocks[0]
    assert block.last_edge == 72 and block.load_edge == 80 and block.wait == 8


def test_busy_array_is_skipped():
    feed = Feed(timing_model())
    last = feed.block(1)
    last = feed.block(last + 1 + 8)
    last = feed.block(last + 1)
    last = feed.block(last + 1)
    blocks = feed.run(last + 600).model.blocks
    assert blocks[3].last_edge == 264
    assert blocks[3].load_edge == 288


# OUTPUT
def test_output_hold_behind_the_block_before():
    feed = full_rate_after(8, blocks=3)
    blocks = feed.model.blocks
    assert blocks[2].load_edge + 200 == 408
    assert blocks[2].first_edge == blocks[1].first_edge + OUTPUT_BEATS == 412
    for block in blocks:
        for beat in range(OUTPUT_BEATS):
            output = feed.outputs[block.first_edge + beat]
            assert output.valid == 1
            assert output.start == int(beat == 0)
            assert output.end == int(beat == OUTPUT_BEATS - 1)
            assert output.uncorr == int(block.result.uncorr)
            assert output.data == block.beats[beat]
    busy = {block.first_edge + beat for block in blocks for beat in range(OUTPUT_BEATS)}
    assert all(output == IDLE_OUTPUT for edge, output in feed.outputs.items() if edge not in busy)


def test_output_and_events_of_real_blocks():
    code = PcdCode(7)
    rng = np.random.default_rng(12)
    softs = []
    for _ in range(2):
        info = rng.integers(0, 2, (code.k, code.k), dtype=np.uint8)
        soft = soft_from_bits(code.encode_block(info), 7)
        soft[5, 9] ^= 0x8
        softs.append(soft)
    feed = Feed(PcdPredictor())
    last = feed.block(3, pack_input_beats(code, softs[0]))
    feed.block(last + 30, pack_input_beats(code, softs[1]), gaps=(0, 17, 40))
    feed.run(900)
    model = feed.model
    for block, soft in zip(model.blocks, softs):
        assert np.array_equal(block.soft, soft)
        result = decode_block(code, soft)
        assert block.beats == pack_output_beats(code, result.info)
        event = feed.events[block.first_edge]
        assert event.delivered and not event.proto
        assert event.uncorr == result.uncorr and event.corrected == result.corrected
    assert model.delivered == 2 and not model.pending()


# INPUT RULES
def test_input_rules():
    model = timing_model()
    errors = []

    def beat(start, en=1, valid=1):
        model.step(valid, start, 0, en)
        errors.append(model.events.proto)
        return model.state

    assert beat(0) == "hunting" and not errors[-1]
    assert beat(1) == "receiving" and not errors[-1]
    for _ in range(62):
        beat(0)
    assert beat(0) == "idle" and len(model.blocks) == 1
    assert beat(0) == "idle" and errors[-1]
    assert beat(1) == "receiving" and not errors[-1]
    assert beat(0, valid=0) == "receiving"
    assert beat(1) == "receiving" and errors[-1]
    assert beat(0, en=0) == "hunting" and not errors[-1]
    assert beat(0) == "hunting" and not errors[-1]
    assert model.protocol_errors == [model.edge - 5, model.edge - 2]
    assert len(model.blocks) == 1 and model.status == (0, 1)


def test_disable_drops_partial_and_keeps_complete():
    feed = Feed(timing_model())
    last = feed.block(1)
    feed.block(last + 1)
    model = feed.run(400, en=lambda edge: int(edge != last + 30)).model
    assert len(model.blocks) == 1 and model.delivered == 1
    assert not model.protocol_errors


# RESETS
def test_reset_sync_timing():
    sync = ResetSync()
    levels = [0, 0, 1, 1, 1, 1, 1, 0, 1, 1, 1, 1, 1]
    seen = [(sync.edge(level), sync.internal, sync.flag) for level in levels]
    assert seen[3] == (None, True, True)
    assert seen[4] == ("released", False, True)
    assert seen[5] == (None, False, False)

    # a one-edge pulse at edge 7
    assert seen[7] == (None, False, False)
    assert seen[8] == (None, False, True)
    assert seen[9] == ("asserted", True, True)
    assert seen[10] == ("released", False, True)
    assert seen[11] == (None, False, False)


def test_data_path_reset_drops_everything():
    feed = Feed(timing_model())
    last = feed.block(1)
    feed.block(last + 1)
    model = feed.model
    feed.run(300)
    assert model.pending() and model.leaving
    reset_edge = model.edge + 1
    model.step(0, 0, 0, 1, dp_reset=True)
    assert not model.pending() and model.status == (0, 0)
    assert all(block.dropped_edge == reset_edge for block in model.blocks)
    for _ in range(400):
        assert model.step(0, 0, 0, 1) == IDLE_OUTPUT
    assert model.origin == reset_edge + 1 and model.delivered == 1
