import dataclasses
import math
import random
from dataclasses import dataclass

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
from kpf_model.timing import block_time, instance_lag
from kpf_model.tx import GroupConfig, TxGroup

from .decoder import DecoderFront

IDLE_PRBS_BITS = 1 << 20
LANES = 32


@dataclass
class GroupSetup:
    index: int = 0
    kind: int = 0
    nphy: int = 1
    base: int = 0
    m: int = 4
    gid: int = 0x05


def period_cycles(m):
    return fmt.period_bits(m) / fmt.WORD_BITS


def config_of(setup):
    return GroupConfig(setup.index, setup.kind, setup.nphy, setup.base, setup.m, setup.gid)


# LINE TIMING
def leading_stall(plan):
    """Cycles with valid low before the lane's first word, from a stall at cycle 0."""
    return sum(length for first, length in plan.stalls if first == 0)


def timing_plans(plans):
    """Copies with the leading stall folded into the delay, for the model's timing functions."""
    return [dataclasses.replace(plan, delay=plan.delay + leading_stall(plan), stalls=[]) for plan in plans]


class RecordList:
    """Decoder records of the words on one group's lanes, in the order the decoder model made them."""

    def __init__(self):
        self.records = []


# ONE GROUP
class Group:
    """One group's configuration, transmitter, lane plans and predictions, and its state in a test.

    A group without a transmitter, or one made from crafted plans, has no
    predictions and is never compared.
    """

    def __init__(self, setup, tx=None, plans=(), seed=None, rng=None, predicted=True, silent=False):
        self.setup = setup
        self.cfg = config_of(setup)
        self.tx = tx
        self.plans = list(plans)
        self.seed = seed
        self.rng = rng
        self.predicted = predicted and tx is not None
        self.silent = silent
        self.phy_stalls = [0] * setup.nphy
        self.members = {}
        if self.predicted:
            for instance in range(self.cfg.instances):
                member = tx.member_of_instance(instance)
                if 0 <= member < self.cfg.instances:
                    self.members.setdefault(member, instance)
            self.refresh()
        self.records = RecordList()
        self.masks = {}
        self.masks_taken = 0
        self._predictor = None
        self._timing_plans = None

        # state in the running test
        self.line_start = 0              # line cycle at which the group's lanes started
        self.check = None
        self.config = None
        self.enabled_cycle = None
        self.lock_window = None          # (last unlocked poll, first locked poll) after the reference
        self.lock_reference = None

    def refresh(self):
        self.lane_lags = [lane_lag_range(self.plans, self.tx, phy)[1] for phy in range(self.cfg.nphy)]
        self.max_skew = max(self.lane_lags)

    def extend_to(self, frames):
        if frames > self.tx.frames:
            self.tx.generate(frames - self.tx.frames)

    # FACTS
    @property
    def index(self):
        return self.setup.index

    @property
    def name(self):
        return f"group {self.setup.index}"

    @property
    def ports(self):
        if not self.predicted:
            return list(self.cfg.ports)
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

    @property
    def physical_lanes(self):
        return sorted(plan.physical for plan in self.plans)

    def phy_physical_lanes(self, phy):
        return [plan.physical for plan in phy_plans(self.plans, self.tx, phy)]

    def lane_map(self):
        """Logical lane number carried on each physical lane."""
        return {plan.physical: plan.lane for plan in self.plans}

    def logical_of(self, phy, q, row):
        return 4 * self.cfg.base + self.cfg.lane_of(phy, q, row)

    def describe(self):
        if not self.predicted:
            return f"{self.name} {self.setup}: crafted lanes {self.lane_map()}"
        return (f"{self.name} {self.setup}: seed {self.seed}, lane map {self.lane_map()}, "
                f"offsets {[plan.offset for plan in self.plans]}, delays {[plan.delay for plan in self.plans]}, "
                f"lane lag {self.lane_lags}, PHY stalls {self.phy_stalls}, {self.tx.frames} frames")

    # TIMING
    def instance_lag(self, frame):
        return instance_lag(timing_plans(self.plans), self.tx, frame)

    def instance_lags(self, frames):
        plans = timing_plans(self.plans)
        return [instance_lag(plans, self.tx, frame) for frame in frames]

    def latest_marker(self, phy, frame):
        return max(marker_cycle(plan, frame) for plan in phy_plans(self.plans, self.tx, phy))

    def block_cycle(self, member, position):
        """Line cycle, from the group's first cycle, of the latest lane holding the block's last bit."""
        if self._timing_plans is None:
            self._timing_plans = timing_plans(self.plans)
        frame, within = divmod(position, self.tx.blocks_per_frame)
        return block_time(self._timing_plans, self.tx, self.members[member], frame, within)

    def line_cycles(self):
        """Cycles until the last lane of the group has sent all its words."""
        bits = self.tx.frames * fmt.period_bits(self.cfg.m)
        return max(leading_stall(plan) + plan.delay + (bits - plan.offset) // fmt.WORD_BITS for plan in self.plans)

    # PREDICTIONS
    @property
    def predictor(self):
        # built at first use, so that bit errors planned after the group was made are predicted
        if self._predictor is None:
            self._predictor = Predictor(self.tx, self.plans, self.records)
        return self._predictor

    def streams(self):
        return [ExpectedStream(self, self.members[member]) for member in sorted(self.members)]

    def frame_of_count(self, lane, count):
        phy = (lane - 4 * self.cfg.base) // self.cfg.lanes_per_phy
        frame = count - self.tx.start_count[phy]
        return frame + 256 if frame < 0 else frame

    def dont_care(self, instance, position):
        # the framer may deliver anything in the symbols of a word the decoder left out
        self._take_drops()
        return self.masks.get((instance, position), 0)

    def dropped_blocks(self):
        self._take_drops()
        return sorted(self.masks)

    def _take_drops(self):
        records = self.records.records
        while self.masks_taken < len(records):
            record = records[self.masks_taken]
            if record.kind == "dropped":
                if record.count is None:
                    break
                self._mask_word(record)
            self.masks_taken += 1

    def _mask_word(self, record):
        cfg = self.cfg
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
                key = (phy * cfg.k + q, (frame + shift) * self.tx.blocks_per_frame + block)
                self.masks[key] = self.masks.get(key, 0) | 1 << within


class ExpectedStream:
    """Blocks one member was sent, as the receiver should deliver them."""

    def __init__(self, group, instance):
        self.group = group
        self.tx = group.tx
        self.instance = instance
        self.blocks_per_frame = group.tx.blocks_per_frame
        self.index = None

    def __len__(self):
        return self.tx.frames * self.blocks_per_frame

    def block(self, position):
        return self.group.predictor.received(self.tx, self.instance, position)[0]

    def mask(self, position):
        return self.group.dont_care(self.instance, position)

    def flags(self, position):
        _, sof, err, _ = self.group.predictor.received(self.tx, self.instance, position)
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


# MAKING GROUPS
def drawn_group(setup, seed, frames, max_offset=59, max_skew=126, shuffle=True, lane_lag=None):
    """A group with random offsets and lane delays, its lane lag at most max_skew or exactly lane_lag."""
    rng = random.Random(seed)
    cfg = config_of(setup)
    if not cfg.valid():
        raise ValueError(f"group configuration {setup} is not valid")
    tx = TxGroup(cfg, rng).generate(frames)
    for _ in range(100):
        plans = group_plans(tx, rng, shuffle=shuffle, max_offset=max_offset, max_delay=max_skew,
                            seed=rng.getrandbits(16))
        lags = [lane_lag_range(plans, tx, phy)[1] for phy in range(cfg.nphy)]
        if max(lags) <= max_skew:
            break
    else:
        raise ValueError("no lane placement within the skew limit")
    if lane_lag is not None:
        for phy in range(cfg.nphy):
            set_lane_lag(plans, tx, phy, lane_lag, rng)
    group = Group(setup, tx, plans, seed=seed, rng=rng)
    group.decoder_seed = rng.getrandbits(32)
    return group


def aligned_group(setup, rng, frames, offset=0, shuffle=True):
    """A group with no lane delay, every lane at one bit offset or, with offset None, each at its own."""
    cfg = config_of(setup)
    if not cfg.valid():
        raise ValueError(f"group configuration {setup} is not valid")
    tx = TxGroup(cfg, rng).generate(frames)
    plans = group_plans(tx, rng, shuffle=shuffle, seed=rng.getrandbits(16))
    for plan in plans:
        plan.offset = rng.randrange(fmt.WORD_BITS) if offset is None else offset
        plan.delay = 0
    return Group(setup, tx, plans, rng=rng)


def crafted_group(setup, plans):
    """A group driven from hand-made lane plans, with nothing predicted."""
    return Group(setup, plans=plans, predicted=False, silent=True)


def frames_for(groups, compare_frames, margin_frames=8, extra_cycles=0):
    """Frames to send: lock and alignment, the compared frames, and room for the closing checks."""
    m = max(group.cfg.m for group in groups)
    delay = max(plan.delay for group in groups for plan in group.plans)
    return 15 + compare_frames + margin_frames + math.ceil((delay + extra_cycles) / period_cycles(m))


# PLACING SKEW
def phy_skew(group, stalls):
    """Hold the lanes of PHY p invalid for stalls[p] cycles before they start."""
    size = group.cfg.lanes_per_phy
    for plan in group.plans:
        stall = stalls[plan.lane // size]
        if stall:
            plan.stalls = [(0, stall)] + list(plan.stalls)
    group.phy_stalls = list(stalls)


def exact_lane_lag(group, lag, rng, phys=None, offset=None):
    """Give every lane of each PHY one bit offset and set the PHY's lane lag to exactly lag.

    The offset is drawn per PHY unless one is given for them all.
    """
    tx = group.tx
    phys = range(group.cfg.nphy) if phys is None else phys
    for phy in phys:
        phy_offset = rng.randint(0, 59) if offset is None else offset
        for plan in phy_plans(group.plans, tx, phy):
            plan.offset = phy_offset
        set_lane_lag(group.plans, tx, phy, lag, rng)
        measured = lane_lag_range(group.plans, tx, phy)
        if measured != (lag, lag):
            raise ValueError(f"PHY {phy} lane lag came out as {measured}, not {lag}")
    group.refresh()


def delay_phy(group, phy, delay, offset=None):
    for plan in phy_plans(group.plans, group.tx, phy):
        plan.delay = delay
        if offset is not None:
            plan.offset = offset


def place_instance_lag(group, lag, late_phy, frames=range(2, 20), lead_offset=None, late_offset=None,
                       earliest=False):
    """Delay one PHY of a bonded group until the instance lag is exactly `lag` at every frame.

    The lanes of each PHY keep one bit offset, the other PHYs that of the
    first lane unless lead_offset is given. The late PHY's offset is
    searched as well, because with equal offsets the lag can alternate
    between two values from frame to frame, and the first delay and offset
    that fit are taken.

    With late_offset the late PHY keeps that offset and the largest delay
    that fits is taken, or with earliest the smallest. These are the two
    edges of the lag, one cycle away from a lag one block longer or shorter.
    """
    lead_offset = group.plans[0].offset if lead_offset is None else lead_offset
    for phy in range(group.cfg.nphy):
        if phy != late_phy:
            delay_phy(group, phy, 0, lead_offset)
    per_block = fmt.BLOCK_BITS / (fmt.WORD_BITS * 4)
    estimate = int(lag * per_block * fmt.period_symbols(group.cfg.m) / fmt.payload_symbols(group.cfg.m))
    offsets = range(fmt.WORD_BITS) if late_offset is None else [late_offset]
    fitting = []
    for delay in range(estimate - 8, estimate + 16):
        for offset in offsets:
            delay_phy(group, late_phy, delay, offset)
            if group.instance_lags(frames[:1]) != [lag]:
                continue
            lags = group.instance_lags(frames)
            if min(lags) == max(lags) == lag:
                fitting.append((delay, offset))
                break
        if fitting and late_offset is None:
            break
    if not fitting:
        raise ValueError(f"no PHY delay gives an instance lag of {lag} blocks")
    if late_offset is not None and not estimate - 8 < fitting[0][0] <= fitting[-1][0] < estimate + 15:
        raise ValueError(f"delays {fitting[0][0]} to {fitting[-1][0]} reach the end of the searched range")
    delay, offset = fitting[0] if earliest or late_offset is None else fitting[-1]
    delay_phy(group, late_phy, delay, offset)
    group.refresh()
    return delay, offset


def place_phy_skew(group, rng, lane_lag, skew, late_phy, frames=range(1, 7)):
    """Give each PHY its own lane skew and put the late PHY's latest lane skew cycles behind."""
    for phy in range(group.cfg.nphy):
        set_lane_lag(group.plans, group.tx, phy, lane_lag, rng)
    others = [phy for phy in range(group.cfg.nphy) if phy != late_phy]
    lead = [max(group.latest_marker(phy, frame) for phy in others) for frame in frames]

    def shifts():
        return [group.latest_marker(late_phy, frame) - ahead for frame, ahead in zip(frames, lead)]

    step = skew - max(shifts())
    for plan in phy_plans(group.plans, group.tx, late_phy):
        plan.delay += step
    if min(plan.delay for plan in group.plans) < 0:
        raise ValueError("PHY skew needs a negative delay")
    group.refresh()
    return shifts()


# LINE SOURCES
def lane_mask(lanes):
    return sum(1 << lane for lane in lanes)


def data_mask(lanes):
    return sum(fmt.WORD_MASK << (fmt.WORD_BITS * lane) for lane in lanes)


def idle_plans(lanes, seed, bits=IDLE_PRBS_BITS):
    return [LanePlan(physical=lane, prbs=True, prbs_bits=bits, seed=seed * 64 + lane) for lane in lanes]


class Segment:
    def __init__(self, driver, lanes, start):
        self.driver = driver
        self.start = start
        self.set_lanes(lanes)

    def set_lanes(self, lanes):
        self.lanes = set(lanes)
        self.valid_mask = lane_mask(self.lanes)
        self.data_mask = data_mask(self.lanes)


class Line:
    """Line source of the lane driver over all groups at once.

    One model LineDriver carries the plans given at the start, and lanes
    without a plan get PRBS so that they have traffic to ignore. replace()
    hands a set of physical lanes to a new driver from a given cycle on,
    which is how a group is changed while the others keep running. Cycles
    count from the first cycle the lane driver presents.

    The idle lanes of the first driver are seeded from idle_seed, and those
    of each later one from seed.
    """

    def __init__(self, plans, seed=1, idle=True, idle_seed=None, idle_bits=IDLE_PRBS_BITS):
        self.seed = seed
        self.idle = idle
        self.idle_bits = idle_bits
        self.cycle = 0
        self.segments = []
        self.pending = []
        self.replacements = 0
        self._add(plans, range(LANES), 0, seed * 16 if idle_seed is None else idle_seed)

    def _add(self, plans, lanes, start, idle_seed):
        lanes = set(lanes)
        used = {plan.physical for plan in plans}
        if not used <= lanes:
            raise ValueError(f"plans for lanes {sorted(used - lanes)} outside {sorted(lanes)}")
        spare = sorted(lanes - used)
        all_plans = list(plans)
        if self.idle and spare:
            all_plans += idle_plans(spare, idle_seed, self.idle_bits)
        driver = LineDriver(all_plans) if all_plans else None
        for segment in self.segments:
            if segment.start <= start:
                segment.set_lanes(segment.lanes - lanes)
        segment = Segment(driver, lanes, start)
        self.segments.append(segment)
        self.replacements += 1
        return segment

    def replace(self, plans, lanes, at):
        """Drive the given physical lanes from plans (PRBS where none) from line cycle at on.

        at must not be earlier than the cycles already handed out, and the
        lane driver reads ahead, so pick it with schedule().
        """
        if at < self.cycle:
            raise ValueError(f"line cycle {at} was already handed out (now {self.cycle})")
        if any(segment.start > at for segment in self.segments):
            raise ValueError("replacements must be scheduled in order")
        self.pending.append((plans, set(lanes), at))

    def schedule(self, margin):
        return self.cycle + margin

    def _activate(self):
        while self.pending and self.pending[0][2] == self.cycle:
            plans, lanes, at = self.pending.pop(0)
            self._add(plans, lanes, at, self.seed * 16 + self.replacements)
        self.segments = [s for s in self.segments if s.lanes or s.start > self.cycle]

    def next_values(self):
        self._activate()
        data = valid = 0
        for segment in self.segments:
            if segment.driver is None:
                continue
            segment_data, segment_valid = segment.driver.next_values()
            data |= segment_data & segment.data_mask
            valid |= segment_valid & segment.valid_mask
        self.cycle += 1
        return data, valid

    def cycle_values(self, n_cycles):
        for _ in range(n_cycles):
            if len(self.segments) == 1 and not self.pending:
                self.cycle += 1
                segment = self.segments[0]
                if segment.driver is None:
                    yield 0, 0
                    continue
                data, valid = segment.driver.next_values()
                yield data & segment.data_mask, valid & segment.valid_mask
            else:
                yield self.next_values()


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


# THE WHOLE LINE
class Scenario:
    """Groups, line and decoder of one test, all from the reference model.

    Every group has its own predictions. The decoder front hands each
    decoder record to the group that owns the record's lane at that time,
    so a group can be replaced by another on the same lanes.
    """

    def __init__(self, seed, dec_latency=16, decoder_gaps=0.5, decoder_seed=None, idle=True, idle_seed=None):
        self.seed = seed
        self.groups = []
        self.dec_latency = dec_latency
        self.decoder_gaps = decoder_gaps
        self.decoder_seed = decoder_seed
        self.decoder_model = None
        self.decoder = DecoderFront()
        self.idle = idle
        self.idle_seed = idle_seed
        self.line = None
        self.start_cycle = lambda: None

    def add(self, *groups):
        self.groups.extend(groups)
        return groups[0] if len(groups) == 1 else groups

    @property
    def frames(self):
        return max(group.tx.frames for group in self.groups if group.predicted)

    @property
    def period_cycles(self):
        return max(group.period_cycles for group in self.groups)

    def build_line(self, groups=None, decoder_seed=None):
        """The line of every group given (all by default), PRBS on the other lanes, and the decoder model."""
        groups = self.groups if groups is None else groups
        plans = [plan for group in groups for plan in group.plans]
        self.line = Line(plans, seed=self.seed, idle=self.idle, idle_seed=self.idle_seed)
        if decoder_seed is None:
            decoder_seed = self.decoder_seed
        if decoder_seed is None:
            decoder_seed = random.Random(self.seed * 7919 + 1).getrandbits(32)
        self.decoder_model = DecoderModel(self.dec_latency, decoder_seed, gap_marker_only=self.decoder_gaps > 0,
                                          gap_probability=self.decoder_gaps)
        self.decoder.model = self.decoder_model
        for group in groups:
            if group not in self.groups:
                self.groups.append(group)
            group.line_start = 0
            self.decoder.own(group)
            if group.silent:
                self.decoder.watch(range(4 * group.setup.base, 4 * group.setup.base + len(group.plans)))
        return self.line

    def replace(self, old, new, margin=1024):
        """Hand the lanes of old (or of the new group's slices) to new from a line cycle margin ahead.

        Returns the line cycle at which the new lanes start. Lanes of old
        that new does not use get PRBS.
        """
        lanes = set(old.physical_lanes if old is not None else []) | set(new.physical_lanes)
        at = self.line.schedule(margin)
        self.line.replace(new.plans, lanes, at)
        new.line_start = at
        if old is not None:
            self.decoder.release(old)
        self.decoder.own(new)
        if new not in self.groups:
            self.groups.append(new)
        return at

    def input_cycle(self, group):
        """Input cycle of a block position: its time on the latest lane of any member.

        For one PHY this is the latency of the interface specification.
        Between PHYs it leaves out the wait for the last PHY, which is skew,
        not latency.
        """
        members = sorted(group.members)
        cache = {}

        def cycle(member, position):
            start = self.start_cycle()
            if start is None:
                return None
            if position not in cache:
                if len(cache) > 64:
                    cache.clear()
                cache[position] = max(group.block_cycle(other, position) for other in members)
            return start + group.line_start + cache[position]

        return cycle

    def dropped_blocks(self):
        return [(group.index,) + key for group in self.groups if group.predicted for key in group.dropped_blocks()]
