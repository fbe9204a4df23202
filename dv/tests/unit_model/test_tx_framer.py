import random

import numpy as np
import pytest

from kpf_model.format import (
    BLOCK_BITS,
    WORD_MASK,
    crc16,
    marker,
    oh_block,
    oh_crc,
    oh_fields,
    symbols,
    words_to_bits,
)
from kpf_model.line import LanePlan, LaneSource, LineDriver
from kpf_model.receiver import IdealReceiver, collect_streams
from kpf_model.tx import GroupConfig
from kpf_model.tx_framer import (
    OH_USED,
    REPLACEMENT_BLOCK,
    REPLACEMENT_USED,
    StandaloneBench,
    TxFramerModel,
    address_of,
)

ALL_READY = 0xFFFF_FFFF
WEIGHTS = 1 << np.arange(10)


# BENCH
def started_bench(configs, seed=1, mids=None, diags=None):
    model = TxFramerModel(seed=seed, record=True)
    bench = StandaloneBench(model)
    bench.power_on()
    while model.draining(model.cycle):
        bench.step(0, 0)
    for slot, value in (mids or {}).items():
        bench.write(address_of("SLOT_MID", slot), value)
    for slot, value in (diags or {}).items():
        bench.write(address_of("SLOT_DIAG", slot), value)
    for cfg in configs:
        bench.write(address_of("GRP_CFG", cfg.index), cfg.register)
    bench.settle()
    return model, bench


def enabled_bench(configs, seed=1):
    model, bench = started_bench(configs, seed)
    run_cycles(bench, 3, ready=lambda t: 0)
    return model, bench


def run_cycles(bench, cycles, valid=lambda t: 0xFF, ready=lambda t: ALL_READY):
    model = bench.model
    for _ in range(cycles):
        t = model.cycle
        bench.step(valid(t), ready(t))


def phy_lane_words(phy, local):
    mask = WORD_MASK
    return [(value >> (60 * local)) & mask for value in phy.taken_words]


# INDEPENDENT LANE STREAMS
def block_value(model, slot, record, gid, mid, diag):
    frame, position, index, _ = record
    if index == OH_USED:
        return oh_block(frame & 255, gid, mid, rsvd=diag)
    if index == REPLACEMENT_USED:
        return REPLACEMENT_BLOCK
    return model.slots[slot].stream.value(index)


def frame_blocks(model, cfg, slot, mid=None, diag=0):
    mid = slot - cfg.base if mid is None else mid
    frames = {}
    for record in model.slots[slot].blocks:
        frames.setdefault(record[0], []).append(block_value(model, slot, record, cfg.gid, mid, diag))
    return {frame: blocks for frame, blocks in frames.items() if len(blocks) == 40 * cfg.m}


def instance_symbols(blocks):
    bits = np.concatenate([
        np.unpackbits(np.frombuffer(b.to_bytes(33, "little"), dtype=np.uint8), bitorder="little")[:BLOCK_BITS]
        for b in blocks])
    return bits.reshape(-1, 10) @ WEIGHTS


def reference_lane_symbols(model, cfg, phy, local, frames, mids=None, diags=None):
    # symbol n of instance q goes to lane q + k * (n mod 4) as payload symbol n / 4
    k = cfg.k
    q, row = local % k, local // k
    slot = cfg.home_slice(phy) + q
    mid = (mids or {}).get(slot)
    blocks = frame_blocks(model, cfg, slot, mid, (diags or {}).get(slot, 0))
    lane = phy * cfg.lanes_per_phy + local
    out = []
    for frame in range(frames):
        out.extend(symbols(marker(lane, frame & 255), 12))
        out.extend(int(s) for s in instance_symbols(blocks[frame])[row::4])
    return out


def symbols_to_words(lane_symbols):
    count = len(lane_symbols) // 6
    return [sum(lane_symbols[6 * w + j] << (10 * j) for j in range(6)) for w in range(count)]


def word_symbols(word):
    return [(word >> (10 * j)) & 0x3FF for j in range(6)]


# WORKED EXAMPLES
def test_marker_example_on_lane_2():
    # at M = 6 every marker starts a word, and COUNT 0x11 is frame 17
    cfg = GroupConfig(0, kind=0, nphy=1, base=0, m=6, gid=1)
    model, bench = started_bench([cfg])
    run_cycles(bench, 18 * 259 + 80)
    words = phy_lane_words(model.runs[0].phys[0], 2)
    first = 17 * (257 * 6 + 12) // 6
    assert words[first:first + 2] == [0x2F0_35A9_6E1B_4D87, 0x5AC_396E_EFD1_102C]
    assert [s for w in words[first:first + 2] for s in word_symbols(w)] == [
        0x187, 0x2D3, 0x2E1, 0x2A5, 0x035, 0x0BC, 0x02C, 0x044, 0x2FD, 0x1BB, 0x039, 0x16B]


def oh_taken(model, slot, frame):
    return next(r for r in model.slots[slot].blocks if r[0] == frame and r[1] == 0)


@pytest.mark.parametrize("frame, gid, mid, crc, top, bottom", [
    (0x00, 0x05, 0, 0x38D3, 0x1_9638, 0x0000_0500_3E5A_C17B),
    (0x7F, 0x05, 1, 0xE47E, 0x0_FC4E, 0x0001_057F_3E5A_C17B),
    (0xFF, 0x2A, 7, 0xB811, 0x1_103A, 0x0007_2AFF_3E5A_C17B),
])
def test_oh_examples_in_lane_words(frame, gid, mid, crc, top, bottom):
    # the MID comes from the slot's position in a bonded group
    cfg = GroupConfig(0, kind=0, nphy=8, base=0, m=4, gid=gid)
    model, bench = started_bench([cfg])
    run_cycles(bench, (frame + 1) * 174 + 60)
    expected = top << 240 | bottom
    blocks = frame_blocks(model, cfg, mid)
    assert blocks[frame][0] == expected
    assert oh_crc(expected) == crc
    lane_symbols = reference_lane_symbols(model, cfg, mid, 0, frame + 1)
    words = symbols_to_words(lane_symbols)
    assert phy_lane_words(model.runs[0].phys[mid], 0)[:len(words)] == words


def test_oh_reserved_example_from_registers():
    # MID 2 by OVERRIDE and SLOT_DIAG 0xDEAD_BEEF, MFAS 1, GID 3
    cfg = GroupConfig(1, kind=0, nphy=1, base=4, m=4, gid=3)
    model, bench = started_bench([cfg], mids={4: 0x102}, diags={4: 0xDEAD_BEEF})
    run_cycles(bench, 2 * 174 + 60)
    blocks = frame_blocks(model, cfg, 4, mid=2, diag=0xDEAD_BEEF)
    fields = oh_fields(blocks[1][0])
    assert (fields["mfas"], fields["gid"], fields["mid"], fields["rsvd32"]) == (1, 3, 2, 0xDEAD_BEEF)
    assert oh_crc(blocks[1][0]) == 0x0889 == crc16(blocks[1][0])
    words = symbols_to_words(reference_lane_symbols(model, cfg, 0, 3, 2, {4: 2}, {4: 0xDEAD_BEEF}))
    assert phy_lane_words(model.runs[1].phys[0], 3)[:len(words)] == words


# MARKER POSITIONS
def test_tr2_marker_across_three_words():
    cfg = GroupConfig(0, kind=0, nphy=1, base=0, m=5, gid=9)
    model, bench = started_bench([cfg])
    run_cycles(bench, 2 * 217 + 40)
    phy = model.runs[0].phys[0]
    for local in range(4):
        words = phy_lane_words(phy, local)
        reference = reference_lane_symbols(model, cfg, 0, local, 2)
        marker_symbols = symbols(marker(local, 1), 12)
        assert 257 * 5 + 12 == 1297
        assert word_symbols(words[216]) == [reference[1296]] + marker_symbols[0:5]
        assert word_symbols(words[217]) == marker_symbols[5:11]
        assert word_symbols(words[218]) == [marker_symbols[11]] + reference[1309:1314]
        assert reference[1296] == reference[12 + 1284]


@pytest.mark.parametrize("m", [4, 5, 6, 7])
def test_marker_starts_at_every_position(m):
    cfg = GroupConfig(0, kind=0, nphy=1, base=0, m=m, gid=2)
    model, bench = started_bench([cfg])
    period = 257 * m + 12
    run_cycles(bench, 7 * period // 6 + 40)
    positions = {(frame * period) % 6 for frame in range(6)}
    assert positions == ({0} if m % 6 == 0 else {0, 2, 4} if m % 2 == 0 else set(range(6)))
    for local in range(4):
        words = symbols_to_words(reference_lane_symbols(model, cfg, 0, local, 6))
        assert phy_lane_words(model.runs[0].phys[0], local)[:len(words)] == words


# ROUND TRIP
def receive_blocks(model, cfg, run):
    streams = {}
    for phy in run.phys:
        for local in range(phy.lanes):
            words = np.array(phy_lane_words(phy, local), dtype=np.uint64)
            streams[phy.lane0 + local] = words_to_bits(words)
    return IdealReceiver(cfg).receive(streams)


def line_blocks(model, cfg, run, seed):
    # every lane at its own bit offset and delay, with gaps, through the line driver
    rng = random.Random(seed)
    driver = LineDriver([])
    longest = 0
    for phy in run.phys:
        for local in range(phy.lanes):
            bits = words_to_bits(np.array(phy_lane_words(phy, local), dtype=np.uint64))
            plan = LanePlan(physical=phy.lane0 + local, offset=rng.randint(0, 59), delay=rng.randint(0, 40),
                            gap_probability=0.1, gap_seed=seed * 100 + local, seed=seed * 100 + local)
            driver.sources[plan.physical] = LaneSource(plan, bits[plan.offset:])
            longest = max(longest, len(driver.sources[plan.physical].words))
    streams = collect_streams(driver, 2 * longest)
    return IdealReceiver(cfg).receive(streams)


def check_round_trip(model, cfg, minimum_frames, through_line=False):
    run = model.runs[cfg.index]
    received = line_blocks(model, cfg, run, cfg.index) if through_line else receive_blocks(model, cfg, run)
    assert sorted(received) == list(range(cfg.instances))
    for member, entries in received.items():
        slot = cfg.base + member
        expected = frame_blocks(model, cfg, slot)
        compared = 0
        for entry in entries:
            frame = entry["count"]
            if frame in expected:
                assert entry["mfas"] == frame & 255
                assert entry["blocks"] == expected[frame]
                compared += 1
        assert compared >= minimum_frames


@pytest.mark.parametrize("kind, nphy, base, m", [(0, 1, 3, 4), (1, 2, 0, 5), (2, 1, 4, 7), (3, 1, 0, 4),
                                                  (0, 4, 4, 6)])
def test_round_trip(kind, nphy, base, m):
    cfg = GroupConfig(kind * 2 + nphy % 2, kind, nphy, base, m, gid=0x30 + kind)
    model, bench = started_bench([cfg], seed=kind * 10 + nphy)
    period = (257 * m + 12) / 6
    run_cycles(bench, int(4 * period) + 60)
    check_round_trip(model, cfg, 3)
    check_round_trip(model, cfg, 2, through_line=True)


def test_round_trip_with_underruns_and_ready_drops():
    cfg = GroupConfig(2, kind=1, nphy=2, base=0, m=4, gid=0x44)
    model, bench = started_bench([cfg], seed=7)
    rng = random.Random(5)
    valid = [rng.random() < 0.7 for _ in range(20000)]
    drops = {}
    for phy in range(2):
        for t in range(20000):
            drops[(phy, t)] = rng.random() < 0.1

    def ready(t):
        value = 0
        for phy in range(2):
            if not drops[(phy, t % 20000)]:
                value |= 0xFF << (8 * phy)
        return value

    run_cycles(bench, 1400, valid=lambda t: 0xFF if valid[t % 20000] else 0x05, ready=ready)
    run = model.runs[2]
    underruns = sum(1 for slot in run.slots for r in slot.blocks if r[2] == REPLACEMENT_USED)
    assert underruns > 0
    check_round_trip(model, cfg, 4)
    for phy in run.phys:
        for local in (0, 5):
            reference = reference_lane_symbols(model, cfg, phy.number, local, 5)
            words = symbols_to_words(reference)
            assert phy_lane_words(phy, local)[:len(words)] == words


# START, FLOW CONTROL AND LATENCY
def test_start_and_first_word():
    cfg = GroupConfig(0, kind=0, nphy=1, base=2, m=4, gid=1)
    model, bench = started_bench([cfg])
    enabled = bench.results[-1].edge
    ready_seen = {}
    words_seen = {}
    for _ in range(60):
        t = model.cycle
        lane_data, ready, _, _ = model.outputs()
        ready_seen[t] = ready
        words_seen[t] = lane_data
        bench.step(0xFF, ALL_READY)
    run = model.runs[0]
    assert run.edp == enabled + 2
    assert run.start == run.edp + 32
    assert not ready_seen[run.edp + 1] >> 2 & 1 and ready_seen[run.edp + 2] >> 2 & 1
    assert words_seen[run.start + 6] == 0
    assert words_seen[run.start + 7] >> (60 * 8) & WORD_MASK == marker(0, 0) & WORD_MASK
    assert all(ready_seen[t] == 0 for t in range(run.edp + 8, run.start + 4))


def test_start_waits_for_every_lane0():
    cfg = GroupConfig(0, kind=0, nphy=2, base=0, m=4, gid=1)
    model, bench = enabled_bench([cfg])
    held = model.runs[0].edp + 100
    run_cycles(bench, 200, ready=lambda t: ALL_READY if t >= held else ALL_READY & ~(1 << 4))
    assert model.runs[0].start == held
    assert not model.runs[0].slip


def test_latency_bound():
    for cfg in (GroupConfig(0, 0, 1, 0, 4, 1), GroupConfig(0, 1, 2, 0, 4, 1), GroupConfig(0, 3, 1, 0, 4, 1)):
        model, bench = started_bench([cfg])
        run_cycles(bench, 2000)
        run = model.runs[0]
        after = [entry[3] for entry in run.latencies if entry[2] >= run.start]
        before = [entry for entry in run.latencies if entry[2] < run.start]
        assert len(after) > 1500 * cfg.instances
        assert len(before) >= 4 * cfg.instances
        assert max(after) <= 32

        # Early blocks count from S. Word w is taken at edge S + 7 + w with ready high throughout.
        for slot, index, accepted, latency in before:
            last_word = (12 + (257 * (index + 1) + 256) // 40) // 6
            assert latency == 7 + last_word <= 32


def test_ready_low_keeps_words_in_order():
    cfg = GroupConfig(0, kind=0, nphy=1, base=0, m=4, gid=1)
    model, bench = started_bench([cfg])
    rng = random.Random(3)
    pattern = [rng.random() < 0.6 for _ in range(3000)]
    run_cycles(bench, 3000, ready=lambda t: ALL_READY if pattern[t % 3000] else 0)
    phy = model.runs[0].phys[0]
    assert phy.c in (1, 2)
    words = symbols_to_words(reference_lane_symbols(model, cfg, 0, 1, 6))
    assert phy_lane_words(phy, 1)[:len(words)] == words


# COUNTERS AND INTERRUPTS
def read_value(bench, name, index=0):
    bench.read(address_of(name, index))
    bench.settle()
    result = bench.results[-1]
    assert not result.errors
    return min(result.expect.fields[0][2]), max(result.expect.fields[0][2])


def test_underrun_counts_and_interrupt():
    cfg = GroupConfig(0, kind=0, nphy=1, base=1, m=4, gid=1)
    model, bench = started_bench([cfg])
    bench.write(address_of("IRQ_ENABLE"), 1 << 1)
    bench.settle()
    run_cycles(bench, 300)
    assert not model.irq_now[1]
    gap_start = model.cycle
    run_cycles(bench, 50, valid=lambda t: 0)
    run_cycles(bench, 50)
    replaced = [r for r in model.slots[1].blocks if r[2] == REPLACEMENT_USED]
    assert replaced and replaced[0][3] > gap_start
    assert model.irq_now == (True, True)
    low, high = read_value(bench, "SLOT_UNDERRUN_CNT", 1)
    assert low == high == len(replaced)
    run_cycles(bench, 10)
    assert read_value(bench, "SLOT_UNDERRUN_CNT", 1) == (0, 0)


def test_mismatch_and_slip():
    cfg = GroupConfig(3, kind=0, nphy=2, base=0, m=4, gid=1)
    model, bench = started_bench([cfg])
    run_cycles(bench, 300)
    run = model.runs[3]
    first = model.cycle
    run_cycles(bench, 10, ready=lambda t: ALL_READY & ~(1 << 2))
    run_cycles(bench, 20)
    assert read_value(bench, "GRP_MISMATCH_CNT", 3) == (10, 10)
    assert not run.slip
    stall = model.cycle
    run_cycles(bench, 600, ready=lambda t: ALL_READY & ~(1 << 4))
    assert run.slip
    slip_event = [e for e in model.events if e[1] == "GRP_SLIP_CNT"]
    assert len(slip_event) == 1 and slip_event[0][0] - stall < 300
    assert read_value(bench, "GRP_SLIP_CNT", 3) == (1, 1)
    assert first < stall


@pytest.mark.parametrize("pattern, after", [
    (0xFFFF_0000, 1), (0x0000_FFFF, 1), (0xFFFF_FFFE, 1), (0xFFFF_0000, 0), (0x0000_FFFF, 0)])
def test_mismatch_in_last_running_cycles(pattern, after):
    cfg = GroupConfig(4, kind=3, nphy=1, base=0, m=4, gid=0x74)
    model, bench = started_bench([cfg])
    run_cycles(bench, 300)
    assert model.runs[4].start is not None
    assert read_value(bench, "GRP_MISMATCH_CNT", 4) == (0, 0)
    bench.write(address_of("GRP_CFG", 4), cfg.register & ~1)
    bench.settle()
    edq = bench.results[-1].edge + 2
    run_cycles(bench, edq + after - model.cycle)
    bench.step(0xFF, pattern)
    run_cycles(bench, 20)
    assert model.runs[4] is None
    assert read_value(bench, "GRP_MISMATCH_CNT", 4) == (1, 1)
    assert model.irq_certain >> 12 & 1


# RESETS
def reset_pulse(bench, rst_n=1, preset_n=1, cycles=10):
    """Sample the given inputs low at one edge L, and return L and blk_ready_o and lane_data_o from cycle L on."""
    model = bench.model
    first_low = model.cycle
    ready, lanes = {}, {}
    for number in range(cycles):
        lanes[model.cycle], ready[model.cycle] = model.outputs()[:2]
        if number:
            bench.step(0, ALL_READY)
        else:
            bench.step(0, ALL_READY, rst_n, preset_n)
    return first_low, ready, lanes


def test_data_path_reset_edges():
    cfg = GroupConfig(0, kind=0, nphy=2, base=0, m=4, gid=1)
    model, bench = started_bench([cfg])
    run_cycles(bench, 300, valid=lambda t: 0)
    first_low, ready, lanes = reset_pulse(bench, rst_n=0)
    assert ready[first_low + 2] == 0x03 and lanes[first_low + 2]
    edp = first_low + 4
    assert all(ready[t] == 0 and lanes[t] == 0 for t in range(first_low + 3, edp + 2))
    assert ready[edp + 2] == 0x03
    assert model.runs[0].edp == edp


def test_register_reset_edges():
    cfg = GroupConfig(0, kind=0, nphy=2, base=0, m=4, gid=1)
    model, bench = started_bench([cfg])
    run_cycles(bench, 300, valid=lambda t: 0)
    first_low, ready, lanes = reset_pulse(bench, preset_n=0)
    assert ready[first_low + 2] == 0x03 and lanes[first_low + 3]
    assert all(ready[t] == 0 for t in range(first_low + 3, first_low + 10))
    assert all(lanes[t] == 0 for t in range(first_low + 4, first_low + 10))
    assert model.grp_cfg[0] == 0 and model.drain_end == [first_low + 3 + 256] * 8

    # a setup sampled at the third edge after the release may wait, one at the fourth may not
    for delay, allowed in ((3, True), (4, False)):
        first_low, _, _ = reset_pulse(bench, preset_n=0, cycles=delay + 1)
        bench.read(address_of("ID"))
        bench.settle()
        result = bench.results[-1]
        assert result.edge - 2 == first_low + 1 + delay and result.wait_allowed == allowed


# REGISTERS
def test_group_cfg_rules_and_drain():
    model = TxFramerModel(seed=2)
    bench = StandaloneBench(model)
    bench.power_on()
    bench.write(address_of("GRP_CFG", 0), GroupConfig(0, 0, 1, 0, 4, 1).register)
    bench.settle()
    assert bench.results[-1].slverr
    while model.draining(model.cycle):
        bench.step(0, 0)
    good = GroupConfig(0, 1, 1, 2, 4, 1).register
    for value in (GroupConfig(0, 1, 1, 1, 4, 1).register, GroupConfig(0, 0, 1, 0, 3, 1).register,
                  GroupConfig(0, 3, 2, 0, 4, 1).register, GroupConfig(0, 0, 0, 0, 4, 1).register):
        bench.write(address_of("GRP_CFG", 0), value)
        bench.settle()
        assert bench.results[-1].slverr
    bench.write(address_of("GRP_CFG", 0), good)
    bench.write(address_of("GRP_CFG", 1), GroupConfig(1, 0, 1, 3, 4, 1).register)
    bench.write(address_of("GRP_CFG", 0), good ^ 0xFF00_0000)
    bench.write(address_of("GRP_CFG", 0), good & ~1 ^ 0xFF00_0000)
    bench.settle()
    assert [r.slverr for r in bench.results[-4:]] == [False, True, True, False]
    assert model.grp_cfg[0] == good & ~1
    disabled = bench.results[-1].edge
    bench.write(address_of("GRP_CFG", 1), GroupConfig(1, 0, 1, 3, 4, 1).register)
    bench.settle()
    assert bench.results[-1].slverr
    while model.cycle <= disabled + 256:
        bench.step(0, 0)
    bench.write(address_of("GRP_CFG", 1), GroupConfig(1, 0, 1, 3, 4, 1).register)
    bench.read(address_of("DRAINING"))
    bench.read(0x0FC)
    bench.write(address_of("SLOT_MID", 0), 0x1FF, strobe=0x3)
    bench.settle()
    assert [r.slverr for r in bench.results[-4:-2]] == [False, False]
    assert bench.results[-2].expect.slverr and bench.results[-1].slverr
    assert bench.results[-3].expect.fields[0][2] == {0}
