import math
import random

import pyuvm

from kpf_env.base_test import ENABLE_WINDOW, KpfBaseTest
from kpf_env.scenario import GroupSetup, aligned_group, delay_phy, exact_lane_lag, frames_for, timing_plans
from kpf_model import format as fmt
from kpf_model.align import enable_search, predict_alignment

ENABLE_SEARCH = 400  # cycles searched for an enable time


class FixedLatency(KpfBaseTest):
    """One group at full load with the lanes of each PHY at one bit offset, every block checked for LATENCY_FIXED.

    The scoreboard takes the time of a block from the latest lane of the
    latest member. The marker at which each PHY was deskewed is the first
    marker tag on its home lane at the decoder port, and it must be one the
    model predicts from the lane timing and the enable. A test that sets
    enable_periods enables the group at the first cycle from that many marker
    periods on at which the model predicts one anchor marker for every PHY.
    """

    setup = GroupSetup(index=0, kind=0, nphy=1, base=0, m=4, gid=0x19)
    offsets = (0,)                   # bit offset of the lanes of each PHY
    phy_delays = (0,)                # cycles each PHY starts behind the line
    lane_lag = 0
    enable_periods = None            # marker periods the lanes run at least before the enable
    compare_frames = 3
    fixed_latency = True
    alignment = None

    def make_scenario(self):
        rng = random.Random(self.seed)
        part = aligned_group(self.setup, rng, 1)
        if self.lane_lag and any(self.phy_delays):
            raise ValueError("a lane lag sets the delay of every lane, so it leaves no room for PHY delays")
        for phy, (offset, delay) in enumerate(zip(self.offsets, self.phy_delays)):
            if self.lane_lag:
                exact_lane_lag(part, self.lane_lag, rng, phys=[phy], offset=offset)
            else:
                delay_phy(part, phy, delay, offset)
        part.refresh()
        self.check(part.lane_lags == [self.lane_lag] * part.cfg.nphy, f"lane lag {part.lane_lags}")
        plans = timing_plans(part.plans)
        if self.enable_periods is not None:
            earliest = math.ceil(self.enable_periods * part.period_cycles)
            part.extend_to(frames_for([part], self.compare_frames, extra_cycles=earliest + ENABLE_SEARCH))

            def single(alignment):
                return all(len(frames) == 1 for frames in alignment.anchors.values())

            enables = range(earliest, earliest + ENABLE_SEARCH)
            self.enable_after, _ = enable_search(plans, part.tx, single, enables, ENABLE_WINDOW)
            if self.enable_after is None:
                raise ValueError(f"no enable within {ENABLE_SEARCH} cycles of {earliest} gives one anchor marker")
        part.extend_to(frames_for([part], self.compare_frames, extra_cycles=self.enable_after or 0))
        self.alignment = predict_alignment(plans, part.tx, self.enable_span())
        when = "before the lanes start" if self.enable_after is None else f"{self.enable_after} cycles after them"
        self.logger.info(f"enable {when}, model anchors {self.alignment.anchors}")
        if self.enable_periods is not None:
            early = predict_alignment(plans, part.tx).anchors
            moved = {phy: [frame + self.enable_periods for frame in frames] for phy, frames in early.items()}
            self.check(self.alignment.anchors == moved,
                       f"model anchors {self.alignment.anchors} with the late enable, {early} without it")
        return self.scenario_of([part])

    async def body(self):
        await self.compare_groups()
        self.note_anchors()

    def note_anchors(self):
        part = self.scenario.groups[0]
        self.check_enable_span(part)
        for phy in range(part.cfg.nphy):
            home = 4 * part.cfg.home_slice(phy)
            frames = [frame for _, lane, _, _, frame in self.scenario.decoder.markers if lane == home]
            if not self.check(len(frames) >= 2 and frames[1] is not None,
                              f"PHY {phy}: no anchor marker found on logical lane {home}"):
                continue
            anchor = frames[1] - 1
            offset = self.offsets[phy]
            expected = self.alignment.anchors[phy]
            symbols = [self.anchor_symbol(frame, offset) for frame in expected]
            self.logger.info(f"PHY {phy} deskewed at the marker of frame {anchor}, which starts at symbol "
                             f"{self.anchor_symbol(anchor, offset)} of a lane word at bit offset {offset}, "
                             f"model frames {expected} at symbols {symbols}")
            self.check(anchor in expected, f"PHY {phy}: anchor marker of frame {anchor}, model predicts {expected}")

    def anchor_symbol(self, frame, offset):
        start = (frame * fmt.period_bits(self.setup.m) - offset) % fmt.WORD_BITS
        return start // fmt.SYMBOL_BITS


# ONE BIT OFFSET, NO SKEW
@pyuvm.test()
class LatencyOffset0(FixedLatency):
    """Lanes at bit offset 0, where every frame starts on a symbol of a lane word."""

    seed = 7101
    offsets = (0,)


@pyuvm.test()
class LatencyOffset1(FixedLatency):
    """Lanes at bit offset 1."""

    seed = 7102
    offsets = (1,)


@pyuvm.test()
class LatencyOffset9(FixedLatency):
    """Lanes at bit offset 9, one bit short of a symbol."""

    seed = 7103
    offsets = (9,)


@pyuvm.test()
class LatencyOffset10(FixedLatency):
    """Lanes at bit offset 10, one whole symbol."""

    seed = 7104
    offsets = (10,)


@pyuvm.test()
class LatencyOffset31(FixedLatency):
    """Lanes at bit offset 31."""

    seed = 7105
    offsets = (31,)


@pyuvm.test()
class LatencyOffset50(FixedLatency):
    """Lanes at bit offset 50."""

    seed = 7106
    offsets = (50,)


@pyuvm.test()
class LatencyOffset59(FixedLatency):
    """Lanes at bit offset 59, the last bit of a lane word."""

    seed = 7107
    offsets = (59,)


# LANE SKEW INSIDE THE PHY
@pyuvm.test()
class LatencyLaneLag128Offset5(FixedLatency):
    """A lane lag of 128 cycles, the largest that passes, at bit offset 5."""

    seed = 7111
    offsets = (5,)
    lane_lag = 128


@pyuvm.test()
class LatencyLaneLag70Offset31(FixedLatency):
    """A lane lag of 70 cycles at bit offset 31."""

    seed = 7112
    offsets = (31,)
    lane_lag = 70


@pyuvm.test()
class LatencyLaneLag17Offset58(FixedLatency):
    """A lane lag of 17 cycles at bit offset 58."""

    seed = 7113
    offsets = (58,)
    lane_lag = 17


# MARKER PHASES
@pyuvm.test()
class LatencyM5(FixedLatency):
    """m = 5, where the marker moves by one symbol of a lane word from one period to the next."""

    seed = 7121
    setup = GroupSetup(index=2, kind=0, nphy=1, base=3, m=5, gid=0x2D)
    offsets = (23,)


@pyuvm.test()
class LatencyM7(FixedLatency):
    """m = 7 with a lane lag of 40 cycles, where the marker moves back by one symbol every period."""

    seed = 7122
    setup = GroupSetup(index=5, kind=0, nphy=1, base=6, m=7, gid=0x4E)
    offsets = (44,)
    lane_lag = 40


@pyuvm.test()
class LatencyEnableAfter1Period(FixedLatency):
    """The enable one marker period late, so that the PHY is deskewed two symbols on from LatencyOffset10."""

    seed = 7123
    offsets = (10,)
    enable_periods = 1


@pyuvm.test()
class LatencyEnableAfter2Periods(FixedLatency):
    """The enable two marker periods late, so that the PHY is deskewed four symbols on from LatencyOffset10."""

    seed = 7124
    offsets = (10,)
    enable_periods = 2


# WIDER AND BONDED GROUPS
@pyuvm.test()
class Latency400G(FixedLatency):
    """A 400G PHY with four instances, its lanes at bit offset 37 and a lane lag of 90 cycles."""

    seed = 7131
    setup = GroupSetup(index=1, kind=2, nphy=1, base=4, m=4, gid=0x61)
    offsets = (37,)
    lane_lag = 90


@pyuvm.test()
class LatencyBonded(FixedLatency):
    """A bonded 2 x 100G group, PHY 1 at its own bit offset and 310 cycles behind PHY 0."""

    seed = 7132
    setup = GroupSetup(index=3, kind=0, nphy=2, base=2, m=4, gid=0x72)
    offsets = (13, 48)
    phy_delays = (0, 310)


@pyuvm.test()
class LatencyBondedLeadLate(FixedLatency):
    """A bonded 2 x 100G group with PHY 0 the late one, 187 cycles behind PHY 1 and at its own bit offset."""

    seed = 7133
    setup = GroupSetup(index=0, kind=0, nphy=2, base=6, m=4, gid=0x83)
    offsets = (2, 55)
    phy_delays = (187, 0)
