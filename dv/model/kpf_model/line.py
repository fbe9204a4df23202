from dataclasses import dataclass, field as dataclass_field

import numpy as np

from .format import WORD_BITS, bits_to_words, period_bits
from .tx import as_random

CHUNK_CYCLES = 2048
PRBS_DEFAULT_BITS = 1 << 20


@dataclass
class LanePlan:
    physical: int
    group: object = None  # TxGroup, None for an idle lane
    lane: int = 0  # logical lane number inside the group
    offset: int = 0  # stream bits dropped before the first word
    delay: int = 0  # random valid words ahead of the stream
    gap_probability: float = 0.0
    gap_seed: int = 0
    bit_errors: list = dataclass_field(default_factory=list)  # stream bit positions
    stalls: list = dataclass_field(default_factory=list)  # (first cycle, cycles) with valid low
    prbs: bool = False
    prbs_bits: int = 0
    seed: int = 0  # junk words and gap data


def prbs31(nbits, seed=0x7FFF_FFFF):
    seed &= 0x7FFF_FFFF
    if not seed:
        raise ValueError("PRBS31 seed must be nonzero")
    bits = np.zeros(max(nbits, 62), dtype=np.uint8)
    bits[:31] = [(seed >> i) & 1 for i in range(31)]
    filled, step = 31, 1
    # x^31 + x^28 + 1 also holds at every power-of-two stride, so each pass
    # can fill 28 * step bits at once
    while filled < len(bits):
        while 31 * step * 2 <= filled:
            step *= 2
        size = min(28 * step, len(bits) - filled)
        bits[filled:filled + size] = (
            bits[filled - 31 * step:filled - 31 * step + size]
            ^ bits[filled - 28 * step:filled - 28 * step + size]
        )
        filled += size
    return bits[:nbits]


def stream_array(plan):
    if plan.group is None and not plan.prbs:
        return np.zeros(0, dtype=np.uint8)
    if plan.prbs:
        nbits = plan.prbs_bits or (
            plan.group.frames * period_bits(plan.group.m) if plan.group else PRBS_DEFAULT_BITS)
        bits = prbs31(nbits, plan.seed % 0x7FFF_FFFF + 1)
    else:
        bits = plan.group.lane_array(plan.lane)
    for position in plan.bit_errors:
        bits[position] ^= 1
    return bits[plan.offset:]


class LaneSource:
    def __init__(self, plan, bits=None):
        self.plan = plan
        rng = np.random.default_rng([plan.seed, plan.physical, 17])
        junk = rng.integers(0, 1 << WORD_BITS, size=plan.delay, dtype=np.uint64)
        bits = stream_array(plan) if bits is None else bits
        self.words = np.concatenate([junk, bits_to_words(bits)]) if len(bits) else junk
        self.noise = rng
        self.gaps = np.random.default_rng([plan.gap_seed, 23]) if plan.gap_probability else None
        self.position = 0
        self.cycle = 0
        self.valid_history = []

    def chunk(self, count):
        if self.gaps is None:
            valid = np.ones(count, dtype=bool)
        else:
            valid = self.gaps.random(count) >= self.plan.gap_probability
        for first, length in self.plan.stalls:
            valid[max(first - self.cycle, 0):max(first + length - self.cycle, 0)] = False
        self.cycle += count
        index = self.position + np.cumsum(valid) - 1
        valid &= index < len(self.words)
        data = self.noise.integers(0, 1 << WORD_BITS, size=count, dtype=np.uint64)
        data[valid] = self.words[index[valid]]
        self.position += int(valid.sum())
        self.valid_history.append(valid)
        return data, valid

    def valid_pattern(self):
        return np.concatenate(self.valid_history) if self.valid_history else np.zeros(0, bool)


class LineDriver:
    def __init__(self, plans, lanes=32):
        self.plans = {plan.physical: plan for plan in plans}
        if len(self.plans) != len(plans):
            raise ValueError("two plans for one physical lane")
        self.lanes = lanes
        self.sources = {}
        for physical, bits in build_streams(plans).items():
            self.sources[physical] = LaneSource(self.plans[physical], bits)
        self.cycle = 0  # cycles handed out by next_values
        self.generated = 0
        self.pending = []

    def words(self, physical):
        return self.sources[physical].words

    def word_cycle(self, physical, word_index):
        # cycle in which word `word_index` (junk words included) was presented
        cycles = np.flatnonzero(self.sources[physical].valid_pattern())
        return int(cycles[word_index]) if word_index < len(cycles) else None

    def chunk_arrays(self, count):
        data = np.zeros((count, self.lanes), dtype=np.uint64)
        valid = np.zeros((count, self.lanes), dtype=np.uint8)
        for physical, source in self.sources.items():
            data[:, physical], valid[:, physical] = source.chunk(count)
        self.generated += count
        return data, valid

    def chunk(self, count):
        data, valid = self.chunk_arrays(count)
        bits = np.unpackbits(data.view(np.uint8).reshape(count, self.lanes, 8),
                             axis=2, bitorder="little")[:, :, :WORD_BITS]
        packed = np.packbits(bits.reshape(count, -1), axis=1, bitorder="little")
        valid_packed = np.packbits(valid, axis=1, bitorder="little")
        return [(int.from_bytes(d.tobytes(), "little"), int.from_bytes(v.tobytes(), "little"))
                for d, v in zip(packed, valid_packed)]

    def next_values(self):
        if not self.pending:
            self.pending = self.chunk(CHUNK_CYCLES)[::-1]
        self.cycle += 1
        return self.pending.pop()

    def cycle_values(self, n_cycles):
        for _ in range(n_cycles):
            yield self.next_values()


def build_streams(plans):
    # build the lanes of one group together so every instance frame is unpacked once
    streams = {}
    by_group = {}
    for plan in plans:
        if plan.group is not None and not plan.prbs:
            by_group.setdefault(id(plan.group), (plan.group, []))[1].append(plan)
        else:
            streams[plan.physical] = stream_array(plan)
    for group, members in by_group.values():
        arrays = group.lane_arrays(sorted({plan.lane for plan in members}))
        for plan in members:
            bits = arrays[plan.lane].copy()
            for position in plan.bit_errors:
                bits[position] ^= 1
            streams[plan.physical] = bits[plan.offset:]
    return streams


# PLANS
def group_plans(tx, rng=None, shuffle=False, across_phys=True, max_offset=0, max_delay=0,
                gap_probability=0.0, seed=0):
    rng = as_random(rng if rng is not None else seed)
    cfg = tx.cfg
    physical = list(cfg.physical_lanes)
    if shuffle:
        if across_phys:
            rng.shuffle(physical)
        else:
            size = cfg.lanes_per_phy
            for start in range(0, len(physical), size):
                part = physical[start:start + size]
                rng.shuffle(part)
                physical[start:start + size] = part
    plans = []
    for lane in range(cfg.lanes):
        plans.append(LanePlan(
            physical=physical[lane], group=tx, lane=lane,
            offset=rng.randint(0, max_offset), delay=rng.randint(0, max_delay),
            gap_probability=gap_probability, gap_seed=seed * 1000 + lane, seed=seed * 1000 + lane))
    return plans


# LANE LAG
def bit_cycle(plan, bit):
    return plan.delay + (bit - plan.offset) // WORD_BITS


def marker_cycle(plan, frame, bit=59):
    return bit_cycle(plan, frame * period_bits(plan.group.m) + bit)


def phy_plans(plans, tx, phy):
    size = tx.cfg.lanes_per_phy
    return [p for p in plans
            if p.group is tx and not p.prbs and p.lane // size == phy]


def lane_lag(plans, tx, phy, frame=1):
    times = [marker_cycle(p, frame) for p in phy_plans(plans, tx, phy)]
    return max(times) - min(times)


def lane_lag_range(plans, tx, phy):
    # the anchor frame moves the marker through every lane word phase
    lags = [lane_lag(plans, tx, phy, frame) for frame in range(1, 7)]
    return min(lags), max(lags)


def set_lane_lag(plans, tx, phy, lag, rng=None, base_delay=0):
    # the first and last lane share an offset, so the lag holds at every anchor marker
    rng = as_random(rng if rng is not None else 0)
    members = phy_plans(plans, tx, phy)
    first, last = rng.sample(members, 2) if len(members) > 1 else (members[0], members[0])
    last.offset = first.offset
    first.delay = base_delay
    last.delay = base_delay + lag
    frames = range(1, 7)
    reference = [marker_cycle(first, f) - first.delay for f in frames]
    for plan in members:
        if plan is first or plan is last:
            continue
        plan.delay = 0
        own = [marker_cycle(plan, f) - r for f, r in zip(frames, reference)]
        low, high = max(base_delay - min(own), 0), base_delay + lag - max(own)
        if low > high:
            plan.offset = first.offset
            low, high = base_delay, base_delay + lag
        plan.delay = rng.randint(low, high)
    return plans
