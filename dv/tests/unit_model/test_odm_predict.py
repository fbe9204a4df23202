from collections import deque
from itertools import islice

import pytest

from kpf_model.odm_mapping import client_overhead, oh_block
from kpf_model.odm_predict import (
    ACQ,
    DISABLED,
    HUNT,
    RUN,
    Block,
    OdmModel,
    crc5_of,
    crc8_of,
    jc_fields,
    payload_blocks,
    sent_order,
    tso_of,
)
from kpf_model.odm_regs import IRQ_LOJ, IRQ_MSIM, address_of, group_config_word, map_word
from kpf_model.pcd_regs import ApbInputs

IDLE_BLOCK = Block(0, 0, 0, 0)


# BENCH
class Bench:
    """Steps the model with block streams, an APB master that waits on the model's pready and planned resets."""

    def __init__(self, num_ports=8, num_channels=64, released=True):
        self.model = OdmModel(num_ports, num_channels)
        self.num_ports = num_ports
        self.streams = []
        self.queue = deque()             # (address, value or None, strobe)
        self.current = None              # [setup inputs, accesses]
        self.completions = []
        self.outputs = {}                # edge -> OdmOutputs
        self.taken = {}                  # edge -> blocks driven
        self.levels = {"rst_ni": {}, "preset_ni": {}}
        self.default_level = {"rst_ni": 0, "preset_ni": 0}
        if released:
            self.idle(4)
            self.release()

    @property
    def edge(self):
        return self.model.edge

    def release(self):
        self.default_level = {"rst_ni": 1, "preset_ni": 1}
        self.idle(4)
        assert not self.model.rst.flag and not self.model.preset.flag

    def level(self, name, edge):
        return self.levels[name].get(edge, self.default_level[name])

    def hold_low(self, name, first, count):
        for edge in range(first, first + count):
            self.levels[name][edge] = 0

    def bus(self):
        if self.current is None:
            if not self.queue:
                return None
            address, value, strobe = self.queue.popleft()
            setup = ApbInputs(1, 0, int(value is not None), address, value or 0, strobe)
            self.current = [setup, 0]
            return setup
        setup, accesses = self.current
        ready = self.model.regs.expected_apb()[0]
        if "pready" in self.model.regs.apb_unchecked():
            ready = 1
        self.current[1] += 1
        return setup._replace(penable=1, pready=ready)

    def step(self):
        edge = self.edge + 1
        blocks = [IDLE_BLOCK] * self.num_ports
        for stream in list(self.streams):
            lanes = next(stream, None)
            if lanes is None:
                self.streams.remove(stream)
                continue
            for port, values in lanes.items():
                blocks[port] = Block(*values)
        self.taken[edge] = blocks
        outputs = self.model.step(blocks=blocks, apb=self.bus(), rst_n=self.level("rst_ni", edge),
                                  preset_n=self.level("preset_ni", edge))
        self.outputs[edge] = outputs
        # the register model keeps its last completion through the edges that reset it instead of a step
        done = self.model.regs.last_completion
        if done is not None and (not self.completions or done is not self.completions[-1]):
            self.completions.append(done)
            self.current = None
        return outputs

    def idle(self, edges):
        for _ in range(edges):
            self.step()

    def until(self, edge):
        while self.edge < edge:
            self.step()

    def transfer(self, address, value=None, strobe=0xF):
        count = len(self.completions)
        self.queue.append((address, value, strobe))
        for _ in range(64):
            self.step()
            if len(self.completions) > count:
                return self.completions[count]
        raise AssertionError("transfer never completed")

    def read(self, name, index=0):
        done = self.transfer(address_of(name, index))
        assert not done.slverr, name
        return done.rdata

    def write(self, name, value, index=0, strobe=0xF):
        return self.transfer(address_of(name, index), value, strobe)

    def words(self, port=None):
        """(edge, port, WordLane) of every word seen at the lanes."""
        found = []
        for edge, outputs in sorted(self.outputs.items()):
            for lane, word in enumerate(outputs.words):
                if word.valid and port in (None, lane):
                    found.append((edge, lane, word))
        return found


# STREAMS
def payload_data(frame, block, member):
    return 1 << 256 | frame << 32 | block << 8 | member


def group_stream(ports, m, frames, client, first_mfas=0, err=None):
    """A group in lockstep: OH block then 40m - 1 payload blocks per frame, client(frame, mfas, q) per OH block."""
    for frame in range(frames):
        mfas = (first_mfas + frame) & 0xFF
        yield {port: (1, 1, 0, oh_block(mfas, 5, q, client(frame, mfas, q))) for q, port in enumerate(ports)}
        for block in range(1, 40 * m):
            yield {port: (1, 0, int(bool(err and err(frame, block, q))), payload_data(frame, block, q))
                   for q, port in enumerate(ports)}


def slot_client(owners, cm=None, d=0, bad_crc8=None, tso=None, jc=None):
    """Client overhead from a map {(q, s): channel}, with a JC in each channel's highest slot.

    owners may also be a function of the multiframe. cm(multiframe, channel)
    gives the Cm sent, bad_crc8(multiframe) spoils its CRC-8, tso(multiframe,
    q, s) can replace the TSO as (channel, valid), and jc(multiframe, channel)
    can replace the JC fields as a dict for client_overhead().
    """
    def client(frame, mfas, q):
        multiframe = frame // 16
        current = owners(multiframe) if callable(owners) else owners
        s = mfas % 16
        channel = current.get((q, s))
        override = tso(multiframe, q, s) if tso else None
        tso_channel, tso_valid = override if override else (channel or 0, channel is not None)
        if channel is None or cm is None:
            return client_overhead(tso_channel, tso_valid)
        highest = max(16 * slot_q + slot_s for (slot_q, slot_s), owner in current.items() if owner == channel)
        if 16 * q + s != highest:
            return client_overhead(tso_channel, tso_valid)
        fields = dict(cm=cm(multiframe, channel), d=d)
        if bad_crc8 is not None and bad_crc8(multiframe):
            fields["crc8_value"] = crc8_of(fields["cm"]) ^ 0x5A
        if jc is not None:
            fields.update(jc(multiframe, channel) or {})
        return client_overhead(tso_channel, tso_valid, **fields)

    return client


def expected_words(ports, m, frames, owners, cm, first_run_frame=16, err=None):
    """(port, data) of every block that leaves as a word, from the data rule, in taking order."""
    pm = payload_blocks(m)
    words = []
    for frame in range(first_run_frame, frames):
        multiframe = frame // 16
        for block in range(1, 40 * m):
            k = (frame % 16) * pm + block - 1
            round_number, s = k // 16 + 1, k % 16
            for q, port in enumerate(ports):
                channel = owners.get((q, s))
                if channel is None:
                    continue
                value = cm(multiframe - 1, channel)
                if (round_number * value) % pm < value:
                    words.append((port, channel, payload_data(frame, block, q)))
    return words


def set_up_group(bench, group, base, nport, m, owners, enable=True):
    for (q, s), channel in owners.items():
        assert not bench.write("MAP", map_word(channel), 16 * (base + q) + s).slverr
    assert not bench.write("GRP_CFG", group_config_word(0, base, nport, m), group).slverr
    assert not bench.write("GRP_COMMIT", 1, group).slverr
    bench.until(bench.model.regs.walks[-1][2] + 3 if bench.model.regs.walks else bench.edge + 16 * nport + 4)
    while bench.model.regs.pending[group]:
        bench.step()
    if enable:
        assert not bench.write("GRP_CFG", group_config_word(1, base, nport, m), group).slverr


# CRCS AND FIELDS
def test_worked_example_crcs():
    assert crc8_of(100) == 0x0B
    assert crc5_of(512) == 0x05
    assert crc8_of(0) == 0xB2
    assert crc8_of(159) == 0xEB
    assert crc8_of(10199) == 0x00
    assert crc5_of(0) == 0x06
    assert crc5_of(1023) == 0x02
    assert sent_order(0x0B, 8) == 0xD0
    assert sent_order(0x05, 5) == 0x14


def test_worked_example_overhead():
    client = 0x52_00D0_0064_85
    block = oh_block(0, 5, 0, client)
    jc = jc_fields(block)
    assert (jc.cm, jc.d, jc.crc8_ok, jc.crc5_ok) == (100, 512, True, True)
    assert tso_of(block) == (True, 5)
    assert client_overhead(5, True, 100, 512) == client
    assert not jc_fields(oh_block(0, 5, 0, 0)).crc8_ok


def test_data_rounds_cm100():
    pm = payload_blocks(4)
    rounds = [j for j in range(1, pm + 1) if (j * 100) % pm < 100]
    assert rounds[:12] == [2, 4, 5, 7, 8, 10, 12, 13, 15, 16, 18, 20]
    assert len(rounds) == 100


# RESET AND BRING-UP
def test_power_on_state():
    bench = Bench()
    assert bench.read("ID") == 0x4B4F_444D
    assert bench.read("SIZE") == 0x4008
    assert bench.read("GRP_CFG", 3) == 0x0004_0100
    assert all(bench.model.group_state(g) == DISABLED for g in range(8))


@pytest.mark.parametrize("capture", [7, 8])
def test_enable_goes_to_hunt_at_w_plus_1(capture):
    bench = Bench()
    w = bench.write("GRP_CFG", group_config_word(1, 0, 1, 4), 0).edge
    assert bench.model.group_state(0) == DISABLED
    bench.step()
    assert bench.model.group_state(0) == HUNT
    # the read's first access cycle ends at W + capture, and GRP_STATUS changes at W + 7
    bench.until(w + capture - 2)
    done = bench.transfer(address_of("GRP_STATUS", 0))
    assert done.edge == w + capture + 1
    assert done.rdata == (HUNT if capture > 7 else DISABLED)


# CHANNELS
def run_channel(owners, m=4, ports=(0,), frames=48, cm=lambda mf, ch: 100, **client_args):
    bench = Bench()
    set_up_group(bench, 0, ports[0], len(ports), m, owners)
    start = bench.edge + 1
    bench.streams.append(group_stream(list(ports), m, frames, slot_client(owners, cm, **client_args)))
    bench.idle(frames * 40 * m + 10)
    return bench, start


def test_cm100_words_in_data_rounds():
    owners = {(0, 3): 5}
    cm = lambda mf, ch: 100          # noqa: E731
    bench, start = run_channel(owners, frames=40, cm=cm)
    seen = [(lane, word.chan, word.data) for _, lane, word in bench.words()]
    assert seen == expected_words([0], 4, 40, owners, cm)
    assert len(seen) == 100 + 100 * 8 // 16 + 1 or len(seen) > 100
    words = bench.words()
    first_edge = words[0][0]
    # slot 3 of round 2 is payload block 16 + 3 of the first RUN multiframe
    assert first_edge == start + 16 * 160 + 1 + 19 + 6
    assert all(not word.err for _, _, word in words)
    assert bench.model.group_state(0) == RUN


def test_two_members_calendar_order():
    owners = {(0, 2): 7, (1, 2): 7, (1, 9): 7, (0, 12): 9}
    cm = lambda mf, ch: 37 if ch == 7 else 159    # noqa: E731
    bench, _ = run_channel(owners, ports=(2, 3), frames=36, cm=cm)
    seen = [(lane, word.chan, word.data) for _, lane, word in bench.words()]
    assert seen == expected_words([2, 3], 4, 36, owners, cm)
    jc_slot = bench.model.active_entry(16 * 3 + 9)
    assert jc_slot == (True, 7, True)
    assert bench.model.active_entry(16 * 2 + 2) == (True, 7, False)


def test_jc_at_multiframe_start():
    owners = {(0, 0): 4}
    cm = lambda mf, ch: (60, 90, 30)[mf % 3]      # noqa: E731
    bench, start = run_channel(owners, frames=48, cm=cm)
    seen = [(lane, word.chan, word.data) for _, lane, word in bench.words()]
    assert seen == expected_words([0], 4, 48, owners, cm)
    events = bench.model.path.jc_events
    # the HUNT-ending block's JC is the first event, at e + 7
    assert events[0][0] == start + 7
    assert [event.cm for _, _, event in events] == [60, 90, 30]
    assert all(event.status == 7 for _, _, event in events)


def test_loj_after_three_failed_jcs():
    owners = {(0, s): 2 for s in range(16)}
    pm = payload_blocks(4)
    bench, start = run_channel(owners, frames=72, cm=lambda mf, ch: pm, bad_crc8=lambda mf: mf >= 1)
    model = bench.model
    assert model.channel(2).loj
    assert model.regs.jc_fails[2] == 3
    assert model.regs.irq_status & IRQ_LOJ
    # the JC slot is (0, 15), in frame 15 of each multiframe; the third failure is in multiframe 3
    oh_edge = start + (3 * 16 + 15) * 160
    words = {edge for edge, _, _ in bench.words()}
    assert {oh_edge + 1 + 6, oh_edge + 3 + 6} <= words
    assert not any(edge >= oh_edge + 4 + 6 for edge in words)
    errored = [edge for edge, _, word in bench.words() if word.err]
    # held from the start of multiframe 2, whose JC came bad in multiframe 1
    assert errored and min(errored) == start + 2 * 16 * 160 + 1 + 6


def test_zero_overhead_gives_loj_and_msim():
    owners = {(0, 1): 3}
    bench = Bench()
    set_up_group(bench, 0, 0, 1, 4, owners)
    start = bench.edge + 1
    bench.streams.append(group_stream([0], 4, 64, lambda frame, mfas, q: 0))
    bench.idle(64 * 160 + 10)
    model = bench.model
    assert not bench.words()
    assert model.channel(3).loj and model.channel(3).msim
    assert model.slot(1).accepted == (False, 0) and model.slot(1).msim
    assert model.regs.irq_status & (IRQ_LOJ | IRQ_MSIM) == IRQ_LOJ | IRQ_MSIM
    assert model.regs.jc_fails[3] == 4
    # an all-zero overhead block is good, so its JC still leaves an event, with both CRCs failed
    events = model.path.jc_events
    assert [edge for edge, _, _ in events] == [start + 16 * 160 * mf + 160 + 7 for mf in range(4)]
    assert all(event == (1, 3, 0, 0, 4) for _, _, event in events)
    assert model.group_state(0) == RUN


def test_fault_sends_group_to_hunt():
    owners = {(0, 3): 5}
    bench = Bench()
    set_up_group(bench, 0, 0, 1, 4, owners)
    start = bench.edge + 1
    client = slot_client(owners, lambda mf, ch: 100)

    def stream():
        for number, lanes in enumerate(group_stream([0], 4, 24, client)):
            if number == 20 * 160:
                lanes = {0: (1, 1, 0, oh_block(99, 5, 0, 0))}
            yield lanes

    bench.streams.append(stream())
    bench.idle(24 * 160 + 20)
    model = bench.model
    assert model.path.sync_losses == [(0, start + 20 * 160)]
    assert model.group_state(0) == HUNT
    assert model.regs.sync_loss[0] == 1
    assert model.channel(5).running is False


def test_hunt_waits_for_frame_zero():
    bench = Bench()
    set_up_group(bench, 0, 0, 1, 4, {})
    start = bench.edge + 1
    bench.streams.append(group_stream([0], 4, 20, lambda frame, mfas, q: 0, first_mfas=13))
    bench.until(start + 3 * 160)
    assert bench.model.group_state(0) == ACQ
    bench.until(start + 3 * 160 - 1)


@pytest.mark.parametrize("lead", [0, 1])
def test_data_path_reset_drops_words(lead):
    owners = {(0, s): 2 for s in range(16)}
    pm = payload_blocks(4)
    bench = Bench()
    set_up_group(bench, 0, 0, 1, 4, owners)
    start = bench.edge + 1
    bench.streams.append(group_stream([0], 4, 40, slot_client(owners, lambda mf, ch: pm)))
    bench.until(start + 33 * 160 + 50 + lead)
    low = bench.edge + 1
    bench.hold_low("rst_ni", low, 3)
    bench.idle(3)
    assert bench.model.group_state(0) == DISABLED
    assert bench.read("GRP_STATUS", 0) == 0
    bench.idle(160)
    # rst_ni first sampled low at L0: the flag sets at L0 + 1 and the internal reset at L0 + 2, so the word at
    # L0 + 2 is the last and WORDS stops at L0 + 1
    words = [edge for edge, _, _ in bench.words()]
    assert max(words) == low + 2
    assert bench.model.group_state(0) == HUNT
    assert bench.model.regs.counters["WORDS"] == len([edge for edge in words if edge <= low + 1])


# SLOT OVERHEAD
def start_group(owners, frames, client, ports=(0,), m=4, irq_enable=0, stream=None):
    bench = Bench()
    if irq_enable:
        bench.write("IRQ_ENABLE", irq_enable)
    set_up_group(bench, 0, ports[0], len(ports), m, owners)
    start = bench.edge + 1
    blocks = group_stream(list(ports), m, frames, client)
    bench.streams.append(stream(blocks) if stream else blocks)
    return bench, start


def changed(blocks, changes):
    """The stream with the cycles numbered in changes replaced by changes[number](lanes), or dropped for None."""
    for number, lanes in enumerate(blocks):
        if number in changes:
            lanes = changes[number](lanes)
            if lanes is None:
                continue
            if isinstance(lanes, list):
                yield from lanes
                continue
        yield lanes


def taken_edges(bench, channel=None):
    return [edge - 6 for edge, _, word in bench.words() if channel in (None, word.chan)]


def test_tso_persistence_msim_squelch_timing():
    owners = {(0, s): 2 for s in range(16)}
    pm = payload_blocks(4)
    mismatch = lambda mf, q, s: (7, True) if s == 5 and 2 <= mf <= 4 else None     # noqa: E731
    client = slot_client(owners, lambda mf, ch: pm, tso=mismatch)
    bench, start = start_group(owners, 130, client, irq_enable=IRQ_MSIM)
    enter = start + (4 * 16 + 5) * 160
    leave = start + (7 * 16 + 5) * 160
    bench.until(enter + 40)
    assert bench.read("SLOT_STATUS", 5) == 0x387
    assert bench.read("CHAN_STATUS", 2) >> 19 & 1
    bench.idle(130 * 160 + 20 - (bench.edge - start))
    edges = set(taken_edges(bench))
    assert {enter + 1, enter + 3} <= edges and enter + 4 not in edges
    assert not any(enter + 4 <= edge < leave + 4 for edge in edges)
    assert {leave + 4, leave + 5} <= edges and leave + 3 not in edges
    assert bench.outputs[enter + 7].irq == 0 and bench.outputs[enter + 8].irq == 1
    assert bench.read("SLOT_STATUS", 5) == 0x182
    assert bench.model.slot(5).accepted == (True, 2)


def test_persistence_needs_three_equal_values():
    owners = {(0, 6): 3}
    alternate = lambda mf, q, s: ((8, True) if mf % 2 else (9, True)) if s == 6 else None   # noqa: E731
    bench, start = start_group(owners, 100, slot_client(owners, lambda mf, ch: 20, tso=alternate))
    bench.idle(100 * 160)
    slot = bench.model.slot(6)
    assert slot.accepted is None and slot.count == 1
    assert not bench.model.channel(3).msim
    assert bench.read("SLOT_STATUS", 6) == 0


def test_crc5_never_fails_and_cm_above_pm_fails():
    owners = {(0, 0): 4}
    jc = lambda mf, ch: {0: dict(crc5_value=crc5_of(0) ^ 1), 1: dict(cm=160)}.get(mf)  # noqa: E731
    bench, start = start_group(owners, 52, slot_client(owners, lambda mf, ch: 50, jc=jc))
    bench.idle(52 * 160 + 10)
    events = [event for _, _, event in bench.model.path.jc_events]
    assert [event.status for event in events] == [0b101, 0b011, 0b111, 0b111]
    assert events[1].cm == 160
    assert bench.model.regs.jc_fails[4] == 1
    words = bench.words()
    held = [edge - 6 for edge, _, word in words if word.err]
    assert held and min(held) >= start + 32 * 160 and max(held) < start + 48 * 160
    assert min(edge - 6 for edge, _, _ in words) > start + 16 * 160


# GROUP CHECKS
@pytest.mark.parametrize("fault", ["missing", "extra", "mfas", "oh_early"])
def test_group_faults(fault):
    owners = {(0, 1): 6, (1, 1): 6}
    client = slot_client(owners, lambda mf, ch: 80)
    at = 20 * 160 + (7 if fault in ("missing", "oh_early") else 0)
    payload = (1, 0, 0, payload_data(99, 1, 1))
    changes = {
        "missing": {at: lambda lanes: {3: lanes[3]}},
        "extra": {at: lambda lanes: [{3: payload, 4: payload}, lanes]},
        "mfas": {at: lambda lanes: {**lanes, 4: (1, 1, 0, oh_block(77, 5, 1, 0))}},
        "oh_early": {at: lambda lanes: {3 + q: (1, 1, 0, oh_block(20, 5, q, 0)) for q in (0, 1)}},
    }[fault]
    bench, start = start_group(owners, 24, client, ports=(3, 4), irq_enable=1,
                               stream=lambda blocks: changed(blocks, changes))
    bench.idle(24 * 160 + 10)
    edge = start + at
    model = bench.model
    assert model.path.sync_losses == [(0, edge)]
    assert bench.outputs[edge + 7].irq == 0 and bench.outputs[edge + 8].irq == 1
    assert not model.channel(6).running
    assert model.group_state(0) == HUNT
    assert max(taken_edges(bench)) < edge
    assert bench.read("SYNC_LOSS", 0) == 1 and bench.read("SYNC_LOSS", 0) == 0


def test_bad_oh_blocks_move_nothing():
    owners = {(0, 0): 4}
    client = slot_client(owners, lambda mf, ch: 159)
    crc_bad = lambda lanes: {0: (1, 1, 0, lanes[0][3] ^ 1 << 250)}              # noqa: E731
    errored = lambda lanes: {0: (1, 1, 1, oh_block(99, 5, 0, 0))}                # noqa: E731
    changes = {32 * 160: crc_bad, 35 * 160: errored}
    bench, start = start_group(owners, 52, client, stream=lambda blocks: changed(blocks, changes))
    bench.idle(52 * 160 + 10)
    model = bench.model
    assert not model.path.sync_losses and model.group_state(0) == RUN
    assert model.regs.jc_fails[4] == 1
    assert len(model.path.jc_events) == 3
    # the CRC-bad block still starts multiframe 2, and its failed JC leaves multiframe 3 held
    edges = taken_edges(bench)
    held = [edge for edge in edges if bench.outputs[edge + 6].words[0].err]
    assert min(held) == start + 48 * 160 + 1
    assert len([edge for edge in edges if start + 32 * 160 <= edge < start + 48 * 160]) == 159


def test_block_err_marks_word():
    owners = {(0, s): 1 for s in range(16)}
    pm = payload_blocks(4)
    bench = Bench()
    set_up_group(bench, 0, 0, 1, 4, owners)
    start = bench.edge + 1
    bench.streams.append(group_stream([0], 4, 36, slot_client(owners, lambda mf, ch: pm),
                                      err=lambda frame, block, q: frame == 20 and block == 5))
    bench.idle(36 * 160 + 10)
    errored = [edge - 6 for edge, _, word in bench.words() if word.err]
    assert errored == [start + 20 * 160 + 5]
    assert bench.read("ERR_WORDS") == 1


# COMMITS UNDER TRAFFIC
def test_commit_copies_at_multiframe_start():
    first = {(0, 1): 10, (0, 2): 11}
    second = {(0, 1): 10, (0, 3): 11, (0, 4): 12}
    owners = lambda mf: first if mf < 2 else second     # noqa: E731
    bench, start = start_group(first, 66, slot_client(owners, lambda mf, ch: 40))
    bench.until(start + 16 * 160 + 300)
    for index, word in ((2, 0), (3, map_word(11)), (4, map_word(12))):
        bench.write("MAP", word, index)
    e = bench.write("GRP_COMMIT", 1, 0).edge
    x = start + 32 * 160
    assert e + 19 < x
    bench.idle(66 * 160 - (bench.edge - start))
    model = bench.model
    assert model.path.copies[-1] == (0, x, [11, 12])
    per_multiframe = {}
    for edge, _, word in bench.words():
        key = (word.chan, (edge - 6 - start) // (16 * 160))
        per_multiframe[key] = per_multiframe.get(key, 0) + 1
    assert per_multiframe[(10, 1)] == per_multiframe[(10, 2)] == per_multiframe[(10, 3)] == 40
    assert (11, 2) not in per_multiframe and (12, 2) not in per_multiframe
    assert per_multiframe[(11, 3)] == per_multiframe[(12, 3)] == 40
    assert model.active_entry(2) == (False, 0, False)


def test_commit_in_acq_waits_for_multiframe_start():
    owners = {(0, 1): 10}
    bench, start = start_group({}, 40, slot_client(owners, lambda mf, ch: 40))
    bench.until(start + 200)
    assert bench.model.group_state(0) == ACQ
    bench.write("MAP", map_word(10), 1)
    bench.write("GRP_COMMIT", 1, 0)
    bench.idle(40 * 160 - (bench.edge - start))
    assert bench.model.path.copies[-1] == (0, start + 16 * 160, [10])
    assert min(taken_edges(bench, 10)) > start + 32 * 160


def test_commit_in_hunt_applies_after_walk():
    bench = Bench()
    bench.write("GRP_CFG", group_config_word(1, 0, 1, 4), 0)
    bench.write("MAP", map_word(33), 15)
    e = bench.write("GRP_COMMIT", 1, 0).edge
    bench.idle(30)
    assert bench.model.group_state(0) == HUNT
    assert bench.model.path.copies == [(0, e + 19, [33])]
    assert bench.model.active_entry(15) == (True, 33, True)


def test_register_reset_holds_transfer():
    bench = Bench()
    bench.write("GRP_CFG", group_config_word(0, 2, 1, 9), 0)
    low = bench.edge + 1
    bench.hold_low("preset_ni", low, 3)
    bench.step()
    done = bench.transfer(address_of("GRP_CFG", 0))
    # setup at L0 + 1, internal reset from L0 + 2 to H3 = L0 + 5, so the transfer completes after H4
    assert done.edge >= low + 7 and done.held
    assert done.rdata == 0x0004_0100
    assert bench.model.group_state(0) == DISABLED


def test_register_reset_spares_transfer_set_up_at_first_low_sample():
    bench = Bench()
    bench.write("GRP_CFG", group_config_word(0, 2, 1, 9), 0)
    low = bench.edge + 1
    bench.hold_low("preset_ni", low, 3)
    done = bench.transfer(address_of("GRP_CFG", 0))
    assert done.edge == low + 2 and not done.held
    assert done.rdata == group_config_word(0, 2, 1, 9)
    assert bench.read("GRP_CFG", 0) == 0x0004_0100


@pytest.mark.parametrize("low_cycles", [1, 2, 3, 5])
def test_register_reset_after_feed_stops_raises_no_msim(low_cycles):
    owners = {(q, s): 3 + 8 * q + s // 4 for q in range(2) for s in range(14)}
    pm = payload_blocks(4)
    bench = Bench()
    bench.write("IRQ_ENABLE", IRQ_MSIM)
    set_up_group(bench, 1, 0, 2, 4, owners)
    start = bench.edge + 1
    stream = group_stream([0, 1], 4, 65, slot_client(owners, lambda mf, ch: pm))
    bench.streams.append(islice(stream, 64 * 160 + 70))
    bench.until(start + 64 * 160 + 70)
    model = bench.model
    assert model.group_state(1) == RUN
    assert all(model.slot(16 * q + s).accepted == (True, channel) for (q, s), channel in owners.items())

    # the register reset is neither an OH block nor a copy
    low = bench.edge + 3
    bench.hold_low("preset_ni", low, low_cycles)
    bench.until(low + low_cycles + 30)
    assert bench.read("IRQ_STATUS") == 0
    assert not any(model.slot(16 * q + s).msim for q, s in owners)
    assert not any(bench.read("SLOT_STATUS", 16 * q + s) & 1 << 9 for q, s in owners)
    assert not any(bench.read("CHAN_STATUS", channel) & 1 << 19 for channel in set(owners.values()))
    assert not any(outputs.irq for outputs in bench.outputs.values())


@pytest.mark.parametrize("offset", [20 * 160 + 31, 31 * 160, 31 * 160 + 1])
def test_register_reset_last_word_and_event(offset):
    owners = {(0, s): 2 for s in range(16)}
    pm = payload_blocks(4)
    bench, start = start_group(owners, 40, slot_client(owners, lambda mf, ch: pm))
    flag_edge = start + offset
    # preset_ni is sampled low once, one edge ahead of L, the edge that sets the flag
    bench.hold_low("preset_ni", flag_edge - 1, 1)
    bench.until(flag_edge + 20)
    before, at = bench.taken[flag_edge - 1][0], bench.taken[flag_edge][0]
    assert offset % 160 or at.sof

    # the block at L - 1 is the last one to leave anything
    edge, _, word = bench.words()[-1]
    if before.sof:
        assert edge == flag_edge + 4
    else:
        assert edge == flag_edge + 5 and word.data == before.data
    events = [edge for edge, outputs in bench.outputs.items() if any(event.valid for event in outputs.events)]
    if before.sof:
        assert max(events) == flag_edge + 6
    else:
        assert max(events) < flag_edge + 7
    if at.sof:
        assert flag_edge - 16 * 160 + 7 in events
    assert bench.model.group_state(0) == DISABLED


@pytest.mark.parametrize("capture", [4, 5, 6])
def test_register_reset_channel_status(capture):
    owners = {(0, s): 2 for s in range(16)}
    pm = payload_blocks(4)
    bench, start = start_group(owners, 40, slot_client(owners, lambda mf, ch: pm))
    running = pm | 1 << 16
    flag_edge = start + 20 * 160 + 31
    bench.until(flag_edge - 8)
    assert bench.read("CHAN_STATUS", 2) == running | 1 << 23

    # claims are gone from L + 1, but a read ending at L + 5 still sees the channel before its restart
    bench.hold_low("preset_ni", flag_edge - 1, 1)
    bench.until(flag_edge + capture - 2)
    done = bench.transfer(address_of("CHAN_STATUS", 2))
    assert done.edge == flag_edge + capture + 1 and not done.held
    assert done.rdata == (running if capture <= 5 else 0)
