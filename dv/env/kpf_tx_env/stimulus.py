import random

from kpf_model.format import KINDS

ALL_LANES = 0xFFFF_FFFF
CHUNK = 512


# VALID PATTERNS
class AlwaysValid:
    def __call__(self, cycle):
        return 1


class NeverValid:
    def __call__(self, cycle):
        return 0


class RandomValid:
    """blk_valid_i high with a fixed probability in each cycle."""

    def __init__(self, probability, seed):
        self.probability = probability
        self.rng = random.Random(seed)
        self.first = 0
        self.values = []

    def __call__(self, cycle):
        while cycle >= self.first + len(self.values):
            self.first += len(self.values)
            self.values = [int(self.rng.random() < self.probability) for _ in range(CHUNK)]
        if cycle < self.first:
            return 1
        return self.values[cycle - self.first]


class GapValid:
    """Runs of valid high and low, each of a length drawn from its own range."""

    def __init__(self, high=(20, 200), low=(1, 40), seed=0):
        self.high = high
        self.low = low
        self.rng = random.Random(seed)
        self.until = 0
        self.level = 0

    def __call__(self, cycle):
        while cycle >= self.until:
            self.level ^= 1
            self.until = max(self.until, cycle) + self.rng.randint(*(self.high if self.level else self.low))
        return self.level


class WindowValid:
    """Another pattern, forced low in windows given as (first cycle, cycles)."""

    def __init__(self, windows, inner=None):
        self.windows = list(windows)
        self.inner = inner or AlwaysValid()

    def add(self, first, cycles):
        self.windows.append((first, cycles))

    def __call__(self, cycle):
        for first, cycles in self.windows:
            if first <= cycle < first + cycles:
                return 0
        return self.inner(cycle)


# READY PATTERNS
def phy_lanes(cfg):
    """(lane 0, lane mask) of every PHY of a group."""
    size = KINDS[cfg.kind].lanes
    out = []
    for phy in range(cfg.nphy):
        lane0 = 4 * cfg.home_slice(phy)
        out.append((lane0, ((1 << size) - 1) << lane0))
    return out


class AllReady:
    def __call__(self, cycle):
        return ALL_LANES


class PhyReady:
    """lane_ready_i equal on the lanes of each PHY, with single-cycle drops and long low runs.

    Lanes outside the given PHYs toggle at random, since no running group
    may look at them.
    """

    def __init__(self, phys, seed, drop=0.05, run_start=0.002, run_length=(20, 120), idle_noise=True):
        self.phys = list(phys)
        self.rng = random.Random(seed)
        self.drop = drop
        self.run_start = run_start
        self.run_length = run_length
        self.idle_noise = idle_noise
        self.low_until = [0] * len(self.phys)
        self.used = 0
        for _, mask in self.phys:
            self.used |= mask
        self.cache = (None, 0)

    def __call__(self, cycle):
        if self.cache[0] == cycle:
            return self.cache[1]
        rng = self.rng
        value = rng.getrandbits(32) & ~self.used if self.idle_noise else ALL_LANES & ~self.used
        for number, (_, mask) in enumerate(self.phys):
            if cycle < self.low_until[number]:
                continue
            if rng.random() < self.run_start:
                self.low_until[number] = cycle + rng.randint(*self.run_length)
                continue
            if rng.random() < self.drop:
                continue
            value |= mask
        self.cache = (cycle, value)
        return value


class LaneDifference:
    """Another ready pattern with lanes other than lane 0 of a PHY flipped in some cycles."""

    def __init__(self, inner, phys, probability, seed, lanes=None):
        self.inner = inner
        self.probability = probability
        self.rng = random.Random(seed)
        self.flippable = []
        for lane0, mask in phys:
            others = mask & ~(1 << lane0)
            if lanes is not None:
                others &= lanes
            if others:
                self.flippable.append(others)
        self.flips = []                  # (cycle, mask) applied

    def __call__(self, cycle):
        value = self.inner(cycle)
        for others in self.flippable:
            if self.rng.random() < self.probability:
                bits = [1 << lane for lane in range(32) if others >> lane & 1]
                flip = self.rng.choice(bits)
                value ^= flip
                self.flips.append((cycle, flip))
        return value


class HeldLow:
    """Another ready pattern with some lanes held low in windows of (first cycle, cycles)."""

    def __init__(self, inner, lanes, windows=()):
        self.inner = inner
        self.lanes = lanes
        self.windows = list(windows)

    def add(self, first, cycles):
        self.windows.append((first, cycles))

    def __call__(self, cycle):
        value = self.inner(cycle)
        for first, cycles in self.windows:
            if first <= cycle < first + cycles:
                return value & ~self.lanes
        return value
