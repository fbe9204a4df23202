# MultiLine(plans) drives every group's lanes and PRBS on the rest; replace() swaps a lane set at a future cycle.
import dataclasses

from kpf_model.format import WORD_BITS, WORD_MASK, period_bits
from kpf_model.line import LanePlan, LineDriver, lane_lag_range, phy_plans, set_lane_lag
from kpf_model.timing import block_time, instance_lag

from .scenario import IDLE_PRBS_BITS

LANES = 32
LANE_SLACK_CYCLES = 8


def lane_mask(lanes):
    return sum(1 << lane for lane in lanes)


def data_mask(lanes):
    return sum(WORD_MASK << (WORD_BITS * lane) for lane in lanes)


def idle_plans(lanes, seed, bits=IDLE_PRBS_BITS):
    return [LanePlan(physical=lane, prbs=True, prbs_bits=bits, seed=seed * 64 + lane) for lane in lanes]


# LINE TIMING
def leading_stall(plan):
    """Cycles with valid low before the lane's first word, from a stall at cycle 0."""
    return sum(length for first, length in plan.stalls if first == 0)


def timing_plans(plans):
    """Copies with the leading stall folded into the delay, for the model's timing functions."""
    return [dataclasses.replace(plan, delay=plan.delay + leading_stall(plan), stalls=[]) for plan in plans]


def phy_skew(scenario, stalls):
    """Hold the lanes of PHY p of a scenario invalid for stalls[p] cycles before they start."""
    size = scenario.cfg.lanes_per_phy
    for plan in scenario.plans:
        stall = stalls[plan.lane // size]
        if stall:
            plan.stalls = [(0, stall)] + list(plan.stalls)
    scenario.phy_stalls = list(stalls)


def exact_lane_lag(scenario, lag, rng, phys=None):
    """Give every lane of each PHY one bit offset and set the PHY's lane lag to exactly lag."""
    tx = scenario.tx
    phys = range(scenario.cfg.nphy) if phys is None else phys
    for phy in phys:
        offset = rng.randint(0, 59)
        for plan in phy_plans(scenario.plans, tx, phy):
            plan.offset = offset
        set_lane_lag(scenario.plans, tx, phy, lag, rng)
        measured = lane_lag_range(scenario.plans, tx, phy)
        if measured != (lag, lag):
            raise ValueError(f"PHY {phy} lane lag came out as {measured}, not {lag}")
    scenario.lane_lags = [lane_lag_range(scenario.plans, scenario.tx, phy)[1]
                          for phy in range(scenario.cfg.nphy)]
    scenario.max_skew = max(scenario.lane_lags)


def group_instance_lag(scenario, frame):
    return instance_lag(timing_plans(scenario.plans), scenario.tx, frame)


def block_cycle(scenario, member, position):
    """Line cycle, from the scenario's first cycle, of the latest lane holding the block's last bit."""
    frame, within = divmod(position, scenario.tx.blocks_per_frame)
    plans = getattr(scenario, "timing_plans", None)
    if plans is None:
        plans = scenario.timing_plans = timing_plans(scenario.plans)
    return block_time(plans, scenario.tx, scenario.members[member], frame, within)


def line_cycles(scenario):
    """Cycles until the last lane of the scenario has sent all its words."""
    bits = scenario.tx.frames * period_bits(scenario.cfg.m)
    return max(leading_stall(plan) + plan.delay + (bits - plan.offset) // WORD_BITS for plan in scenario.plans)


# LINE SOURCE
class Segment:
    def __init__(self, driver, lanes, start):
        self.driver = driver
        self.start = start
        self.set_lanes(lanes)

    def set_lanes(self, lanes):
        self.lanes = set(lanes)
        self.valid_mask = lane_mask(self.lanes)
        self.data_mask = data_mask(self.lanes)


class MultiLine:
    """Line source of the lane driver over all groups at once.

    One model LineDriver carries the plans given at the start, and lanes
    without a plan get PRBS so that they have traffic to ignore. replace()
    hands a set of physical lanes to a new driver from a given cycle on,
    which is how a group is changed while the others keep running. Cycles
    count from the first cycle the lane driver presents.
    """

    def __init__(self, plans, seed=1, idle=True, idle_bits=IDLE_PRBS_BITS):
        self.seed = seed
        self.idle = idle
        self.idle_bits = idle_bits
        self.cycle = 0
        self.segments = []
        self.pending = []
        self.replacements = 0
        self._add(plans, range(LANES), 0)

    def _add(self, plans, lanes, start):
        lanes = set(lanes)
        used = {plan.physical for plan in plans}
        if not used <= lanes:
            raise ValueError(f"plans for lanes {sorted(used - lanes)} outside {sorted(lanes)}")
        spare = sorted(lanes - used)
        all_plans = list(plans)
        if self.idle and spare:
            all_plans += idle_plans(spare, self.seed * 16 + self.replacements, self.idle_bits)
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
            self._add(plans, lanes, at)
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
