import math
import random

import numpy as np

from kpf_model import format as fmt
from kpf_model.decoder import DecoderModel
from kpf_model.line import (
    LanePlan,
    LineDriver,
    group_plans,
    lane_lag_range,
    marker_cycle,
    phy_plans,
    prbs31,
    set_lane_lag,
)
from kpf_model.predict import Predictor
from kpf_model.timing import block_input_cycle, instance_lag
from kpf_model.tx import GroupConfig, TxGroup

from .scenario import AlignedDecoder, period_cycles
from .signals import timebase

IDLE_PRBS_BITS = 1 << 20
LANES = 32


# EXPECTED BLOCKS PER MEMBER
class MemberStream:
    """Blocks one member was sent, as the receiver should deliver them."""

    def __init__(self, scenario, part, instance):
        self.scenario = scenario
        self.tx = part.tx
        self.instance = instance
        self.blocks_per_frame = part.tx.blocks_per_frame
        self.index = None

    def __len__(self):
        return self.tx.frames * self.blocks_per_frame

    def block(self, position):
        return self.scenario.predictor.received(self.tx, self.instance, position)[0]

    def mask(self, position):
        return self.scenario.dont_care(self.tx, self.instance, position)

    def flags(self, position):
        _, sof, err, _ = self.scenario.predictor.received(self.tx, self.instance, position)
        return bool(sof), bool(err)

    def matches(self, position, block):
        return (block ^ self.block(position)) & ~self.mask(position) == 0

    def oh_frames(self, block):
        return [frame for frame in range(self.tx.frames)
                if self.matches(frame * self.blocks_per_frame, block)]

    def find(self, block, position):
        if self.index is None:
            self.index = {}
            for other in range(len(self)):
                self.index.setdefault(self.block(other), []).append(other)
        found = self.index.get(block, [])
        later = [p for p in found if p > position]
        earlier = [p for p in found if p < position]
        if later:
            return later[0]
        return earlier[-1] if earlier else None


# ONE GROUP
class GroupPart:
    """One group's transmitter and lane plans."""

    def __init__(self, setup, tx, plans):
        self.setup = setup
        self.cfg = tx.cfg
        self.tx = tx
        self.plans = plans
        self.members = {}
        for instance in range(self.cfg.instances):
            member = tx.member_of_instance(instance)
            if 0 <= member < self.cfg.instances:
                self.members.setdefault(member, instance)
        self.refresh()

    def refresh(self):
        self.lane_lags = [lane_lag_range(self.plans, self.tx, phy)[1] for phy in range(self.cfg.nphy)]
        self.max_skew = max(self.lane_lags)

    def extend_to(self, frames):
        if frames > self.tx.frames:
            self.tx.generate(frames - self.tx.frames)

    @property
    def ports(self):
        return [self.cfg.base + member for member in sorted(self.members)]

    @property
    def blocks_per_frame(self):
        return self.tx.blocks_per_frame

    @property
    def period_cycles(self):
        return period_cycles(self.cfg.m)

    @property
    def logical_lanes(self):
        return range(4 * self.cfg.base, 4 * self.cfg.base + self.cfg.lanes)

    def physical_lanes(self):
        return [plan.physical for plan in self.plans]

    def phy_physical_lanes(self, phy):
        return [plan.physical for plan in phy_plans(self.plans, self.tx, phy)]

    def lane_map(self):
        return {plan.physical: plan.lane for plan in self.plans}

    def logical_of(self, phy, q, row):
        return 4 * self.cfg.base + self.cfg.lane_of(phy, q, row)

    def instance_lags(self, frames):
        return [instance_lag(self.plans, self.tx, frame) for frame in frames]

    def latest_marker(self, phy, frame):
        return max(marker_cycle(plan, frame) for plan in phy_plans(self.plans, self.tx, phy))


def make_part(setup, rng, frames, offset=0, shuffle=True):
    """A group with no lane delay, every lane at one bit offset or, with offset None, each at its own."""
    cfg = GroupConfig(setup.index, setup.kind, setup.nphy, setup.base, setup.m, setup.gid)
    if not cfg.valid():
        raise ValueError(f"group configuration {setup} is not valid")
    tx = TxGroup(cfg, rng).generate(frames)
    plans = group_plans(tx, rng, shuffle=shuffle, seed=rng.getrandbits(16))
    for plan in plans:
        plan.offset = rng.randrange(fmt.WORD_BITS) if offset is None else offset
        plan.delay = 0
    return GroupPart(setup, tx, plans)


def delay_phy(part, phy, delay, offset=None):
    for plan in phy_plans(part.plans, part.tx, phy):
        plan.delay = delay
        if offset is not None:
            plan.offset = offset


def place_instance_lag(part, lag, late_phy, frames=range(2, 20)):
    """Delay one PHY of a bonded group until the instance lag is exactly `lag` at every frame.

    The lanes of each PHY keep one bit offset. The late PHY's offset is
    searched as well, because with equal offsets the lag can alternate
    between two values from frame to frame.
    """
    lead_offset = part.plans[0].offset
    for phy in range(part.cfg.nphy):
        if phy != late_phy:
            delay_phy(part, phy, 0, lead_offset)
    per_block = fmt.BLOCK_BITS / (fmt.WORD_BITS * 4)
    estimate = int(lag * per_block * fmt.period_symbols(part.cfg.m) / fmt.payload_symbols(part.cfg.m))
    for delay in range(estimate - 8, estimate + 16):
        for offset in range(fmt.WORD_BITS):
            delay_phy(part, late_phy, delay, offset)
            if part.instance_lags(frames[:1]) != [lag]:
                continue
            lags = part.instance_lags(frames)
            if min(lags) == max(lags) == lag:
                part.refresh()
                return delay, offset
    raise ValueError(f"no PHY delay gives an instance lag of {lag} blocks")


def place_phy_skew(part, rng, lane_lag, phy_skew, late_phy, frames=range(1, 7)):
    """Give each PHY its own lane skew and put the late PHY's latest lane phy_skew cycles behind."""
    for phy in range(part.cfg.nphy):
        set_lane_lag(part.plans, part.tx, phy, lane_lag, rng)
    others = [phy for phy in range(part.cfg.nphy) if phy != late_phy]
    lead = [max(part.latest_marker(phy, frame) for phy in others) for frame in frames]

    def shifts():
        return [part.latest_marker(late_phy, frame) - ahead for frame, ahead in zip(frames, lead)]

    step = phy_skew - max(shifts())
    for plan in phy_plans(part.plans, part.tx, late_phy):
        plan.delay += step
    if min(plan.delay for plan in part.plans) < 0:
        raise ValueError("PHY skew needs a negative delay")
    part.refresh()
    return shifts()


# DECODER TAP
class DecoderTap:
    """Decoder model front end that follows the marker tags of every logical lane.

    Hooks see each marker tag before the model takes the word, so they can
    plan errors for the words that follow it.
    """

    def __init__(self, model, scenario):
        self.model = model
        self.scenario = scenario
        self.positions = [set() for _ in range(LANES)]
        self.frame = [None] * LANES
        self.hooks = []
        self.words = [0] * LANES
        self.checked = []
        self.mismatches = []
        self.markers = []  # (cycle, lane, word, position, frame) of every tag

    def step(self, data, valid, mtag):
        lanes = valid
        while lanes:
            lane = (lanes & -lanes).bit_length() - 1
            lanes &= lanes - 1
            self.words[lane] += 1
            tag = mtag >> (4 * lane) & 15
            if tag & 8:
                self._marker(lane, tag & 7)
        answer = self.model.step(data, valid, mtag)
        if self.checked:
            self._check_frames()
        return answer

    def _marker(self, lane, position):
        self.positions[lane].add(position)
        previous = self.model.period[lane]
        frame = None
        if previous is not None and previous.count is not None:
            frame = self.scenario.frame_of_count(lane, previous.count + 1)
        self.frame[lane] = frame
        word = self.model.word_index[lane]
        self.markers.append((timebase().cycle(), lane, word, position, frame))
        self.hooks = [hook for hook in self.hooks if not hook(lane, word, position, frame)]

    def expect_frame(self, lane, frame):
        # the model resolves the count a few words later, and both must agree
        self.checked.append((lane, frame, None))

    def _check_frames(self):
        pending = []
        for lane, frame, period in self.checked:
            period = period or self.model.period[lane]
            if period.count is None:
                pending.append((lane, frame, period))
                continue
            resolved = self.scenario.frame_of_count(lane, period.count)
            if resolved != frame:
                self.mismatches.append((lane, frame, resolved))
        self.checked = pending

    # ERROR PLANS
    def words_of(self, word, position, first_symbol, n_symbols):
        """Words after a marker tag that hold payload symbols first_symbol onward of that frame."""
        start = position + fmt.MARKER_SYMBOLS + first_symbol
        end = start + n_symbols - 1
        return word + start // fmt.WORD_SYMBOLS, end // fmt.WORD_SYMBOLS - start // fmt.WORD_SYMBOLS + 1

    def mark_frame(self, lane, frame, first_symbol, n_symbols):
        """Mark payload symbols of one frame on one logical lane uncorrectable."""

        def hook(seen_lane, word, position, seen_frame):
            if seen_lane != lane or seen_frame != frame:
                return False
            first, count = self.words_of(word, position, first_symbol, n_symbols)
            self.model.add_uncorrectable(lane, first, count)
            self.expect_frame(lane, frame)
            return True

        self.hooks.append(hook)

    def mark_oh(self, part, instance, frame, n_symbols=7):
        """Mark the words holding the OH block of one instance in one frame."""
        phy, q = divmod(instance, part.cfg.k)
        for row in range(4):
            self.mark_frame(part.logical_of(phy, q, row), frame, 0, n_symbols)

    def at_marker(self, lane, action, shifted_only=False):
        """Run action(word, position, frame) at the next marker tag of a lane, once."""

        def hook(seen_lane, word, position, frame):
            if seen_lane != lane or (shifted_only and position == 0):
                return False
            action(word, position, frame)
            return True

        self.hooks.append(hook)


# THE WHOLE LINE
class InstScenario:
    """Groups, line, decoder and predictions for one test, all from the reference model."""

    def __init__(self, parts, seed, dec_latency=16, decoder_gaps=0.5, idle_traffic=True):
        self.parts = list(parts)
        self.seed = seed
        self.rng = random.Random(seed * 7919 + 1)
        plans = [plan for part in self.parts for plan in part.plans]
        used = {plan.physical for plan in plans}
        self.idle_plans = []
        if idle_traffic:
            for physical in range(LANES):
                if physical not in used:
                    self.idle_plans.append(LanePlan(physical=physical, prbs=True, prbs_bits=IDLE_PRBS_BITS,
                                                    seed=seed * 64 + physical))
        self.line = LineDriver(plans + self.idle_plans)
        self.dec_latency = dec_latency
        self.decoder_model = DecoderModel(dec_latency, self.rng.getrandbits(32),
                                          gap_marker_only=decoder_gaps > 0, gap_probability=decoder_gaps)
        self.predictor = Predictor([part.tx for part in self.parts], plans, self.decoder_model)
        self.tap = DecoderTap(self.decoder_model, self)
        self.decoder = AlignedDecoder(self.tap)
        self.driver_start = lambda: None
        self.masks = {}
        self.masks_taken = 0

    @property
    def frames(self):
        return max(part.tx.frames for part in self.parts)

    @property
    def period_cycles(self):
        return max(part.period_cycles for part in self.parts)

    def part_of_lane(self, lane):
        for part in self.parts:
            if lane in part.logical_lanes:
                return part
        return None

    def frame_of_count(self, lane, count):
        part = self.part_of_lane(lane)
        phy = (lane - 4 * part.cfg.base) // part.cfg.lanes_per_phy
        frame = count - part.tx.start_count[phy]
        return frame + 256 if frame < 0 else frame

    def streams(self, part):
        return [MemberStream(self, part, part.members[member]) for member in sorted(part.members)]

    def input_cycle(self, part):
        """Cycle of the lane word with a block's last bit, for lanes valid in every cycle."""

        def cycle(member, position):
            start = self.driver_start()
            if start is None:
                return None
            frame, within = divmod(position, part.blocks_per_frame)
            return start + block_input_cycle(part.plans, part.tx, part.members[member], frame, within)

        return cycle

    # BITS OF DROPPED WORDS
    def dont_care(self, tx, instance, position):
        # the framer may deliver anything in the symbols of a word the decoder left out
        self._take_drops()
        return self.masks.get((id(tx), instance, position), 0)

    def _take_drops(self):
        records = self.decoder_model.records
        while self.masks_taken < len(records):
            record = records[self.masks_taken]
            if record.kind == "dropped":
                if record.count is None:
                    break
                self._mask_word(record)
            self.masks_taken += 1

    def _mask_word(self, record):
        part = self.part_of_lane(record.lane)
        if part is None:
            return
        tx, cfg = part.tx, part.cfg
        phy, q, row = cfg.lane_position(record.lane - 4 * cfg.base)
        frame = self.frame_of_count(record.lane, record.count)
        period = fmt.period_symbols(cfg.m)
        for j in range(fmt.WORD_SYMBOLS):
            shift, symbol = divmod(record.offset + j, period)
            if symbol < fmt.MARKER_SYMBOLS:
                continue
            first = fmt.SYMBOL_BITS * (4 * (symbol - fmt.MARKER_SYMBOLS) + row)
            for bit in range(first, first + fmt.SYMBOL_BITS):
                block, within = divmod(bit, fmt.BLOCK_BITS)
                key = (id(tx), phy * cfg.k + q, (frame + shift) * tx.blocks_per_frame + block)
                self.masks[key] = self.masks.get(key, 0) | 1 << within

    def dropped_blocks(self):
        self._take_drops()
        return sorted(key[1:] for key in self.masks)


# RANDOM LINE
class PrbsLine:
    """PRBS31 on the given physical lanes in every cycle, each lane from its own seed."""

    STRIDE = 4096

    def __init__(self, lanes, seed):
        self.lanes = list(lanes)
        self.history = {}
        self.pending = {}
        for lane in self.lanes:
            self.history[lane] = prbs31(31 * self.STRIDE, (seed * 131 + lane) % 0x7FFF_FFFF + 1)
            self.pending[lane] = self.history[lane][:0]
        self.mask = sum(1 << lane for lane in self.lanes)
        self.generated = 0

    def _bits(self, lane, count):
        # x^31 + x^28 + 1 also holds at stride 4096, so each pass makes 28 * 4096 bits
        bits = self.pending[lane]
        while len(bits) < count:
            history = self.history[lane]
            new = history[:28 * self.STRIDE] ^ history[3 * self.STRIDE:]
            self.history[lane] = np.concatenate([history[28 * self.STRIDE:], new])
            bits = np.concatenate([bits, new])
        self.pending[lane] = bits[count:]
        return bits[:count]

    def cycle_values(self, n_cycles):
        data = np.zeros((n_cycles, LANES, 64), dtype=np.uint8)
        for lane in self.lanes:
            data[:, lane, :fmt.WORD_BITS] = self._bits(lane, n_cycles * fmt.WORD_BITS).reshape(n_cycles, -1)
        packed = np.packbits(data[:, :, :fmt.WORD_BITS].reshape(n_cycles, -1), axis=1, bitorder="little")
        self.generated += n_cycles
        return [(int.from_bytes(row.tobytes(), "little"), self.mask) for row in packed]


class SilentDecoder:
    """Decoder port answer for a line that must never reach it: count what was sent, return nothing."""

    def __init__(self):
        self.words = 0
        self.first_cycle = None

    def step(self, data, valid, mtag):
        if valid and self.first_cycle is None:
            self.first_cycle = timebase().cycle()
        self.words += valid.bit_count()
        return 0, 0, 0


def frames_for(parts, compare_frames, margin_frames=8, extra_cycles=0):
    """Frames to send: lock and alignment, the compared frames, and room for the closing checks."""
    m = max(part.cfg.m for part in parts)
    delay = max(plan.delay for part in parts for plan in part.plans)
    return 15 + compare_frames + margin_frames + math.ceil((delay + extra_cycles) / period_cycles(m))

