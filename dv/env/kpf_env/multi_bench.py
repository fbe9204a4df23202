# Use: subclass MultiGroupTest, new_group() per group, bring_up(), run_to_end(); replace_group() swaps lanes mid-run.
import math
import random
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ClockCycles

from kpf_model.decoder import DecoderModel
from kpf_model.tx import GroupConfig

from .apb import ApbAgent
from .base_test import KpfBaseTest
from .decoder import DecoderResponder
from .env import DRAIN_CYCLES, KpfEnv
from .lanes import LaneDriver
from .monitors import BlockMonitor, IrqMonitor
from .multi_line import (
    MultiLine,
    block_cycle,
    exact_lane_lag,
    leading_stall,
    line_cycles,
    phy_skew,
)
from .multi_scoreboard import MultiScoreboard
from .regs import GroupStatus, LaneStatus, address_of, grp_cfg
from .report import ErrorLog
from .scenario import AlignedDecoder, GroupScenario, period_cycles
from .watchdog import CycleWatchdog


class MultiEnv(KpfEnv):
    def build_phase(self):
        self.dut = cocotb.top
        self.apb = ApbAgent("apb", self)
        self.lanes = LaneDriver("lanes", self)
        self.decoder = DecoderResponder("decoder", self)
        self.blocks = BlockMonitor("blocks", self)
        self.irq = IrqMonitor("irq", self)
        self.scoreboard = MultiScoreboard("scoreboard", self)
        self.watchdog = CycleWatchdog("watchdog", self)


class MultiDecoder:
    """One decoder model over all 32 logical lanes, its records handed to the group that owns the lane."""

    def __init__(self, dec_latency, seed, gaps):
        self.model = DecoderModel(dec_latency, seed, gap_marker_only=gaps > 0, gap_probability=gaps)
        self.owner = [None] * 32
        self.aligned = AlignedDecoder(self.model, self._records)
        self.words = [0] * 32
        self.watched = 0

    def watch(self, lanes):
        """Count the words the framer sends on these logical lanes."""
        for lane in lanes:
            self.watched |= 1 << lane

    def words_sent_on(self, lanes):
        return sum(self.words[lane] for lane in lanes)

    def words_sent(self, scenario):
        return self.words_sent_on(range(4 * scenario.cfg.base, 4 * scenario.cfg.base + scenario.cfg.lanes))

    def own(self, scenario):
        for lane in range(4 * scenario.cfg.base, 4 * scenario.cfg.base + scenario.cfg.lanes):
            self.owner[lane] = scenario

    def release(self, scenario):
        self.owner = [None if owner is scenario else owner for owner in self.owner]

    def step(self, data, valid, mtag):
        counted = valid & self.watched
        while counted:
            self.words[(counted & -counted).bit_length() - 1] += 1
            counted &= counted - 1
        return self.aligned.step(data, valid, mtag)

    def _records(self, records):
        by_owner = {}
        for owner in self.owner:
            if owner is not None:
                by_owner.setdefault(id(owner), (owner, []))
        for record in records:
            owner = self.owner[record.lane]
            if owner is not None:
                by_owner[id(owner)][1].append(record)
        for owner, owned in by_owner.values():
            owner._records(owned)


@dataclass
class GroupRun:
    """One group of a multi-group test: its configuration, line and checks."""

    setup: object
    scenario: GroupScenario = None   # None for a crafted line with no predictions
    plans: list = field(default_factory=list)
    silent: bool = False
    line_start: int = 0              # line cycle at which the group's lanes started
    check: object = None
    config: int = None
    enabled_cycle: int = None
    lock_window: tuple = None        # (last unlocked poll, first locked poll) after the reference
    lock_reference: int = None

    @property
    def index(self):
        return self.setup.index

    @property
    def name(self):
        return f"group {self.setup.index}"

    def setup_ports(self):
        setup = self.setup
        return GroupConfig(setup.index, setup.kind, setup.nphy, setup.base, setup.m, setup.gid).ports

    @property
    def physical_lanes(self):
        return sorted(plan.physical for plan in self.plans)


class MultiGroupTest(KpfBaseTest):
    """Several groups at once on disjoint slices, over one line, one decoder and one scoreboard."""

    frames_bringup = 18
    frames_compared = 20
    frames_margin = 6

    def build_phase(self):
        self.env = MultiEnv("env", self)
        self.checks = ErrorLog(keep=40)
        self.rng = random.Random(self.seed)
        self.history = {}                # group -> [(cycle, GroupStatus)] seen by the tracer
        self.tracer = None
        self.runs = []
        self.line = None
        self.multi_decoder = None

    # GROUPS
    def new_group(self, setup, frames=None, seed=None, max_offset=59, max_skew=126, shuffle=True,
                  lane_lag=None, phy_stalls=None, silent=False, min_cycles=0):
        """A group with a model transmitter and lane plans.

        lane_lag sets every PHY's lane lag exactly, with one bit offset per
        PHY. phy_stalls holds the lanes of PHY p invalid for phy_stalls[p]
        cycles, which is skew between PHYs that starts with the lanes turning
        valid.
        """
        if frames is None:
            period = period_cycles(setup.m)
            frames = (self.frames_bringup + self.frames_compared + max(self.frames_margin, math.ceil(2000 / period))
                      + math.ceil(max(phy_stalls or [0]) / period))
            frames = max(frames, math.ceil(min_cycles / period) + 1)
        seed = self.rng.getrandbits(24) if seed is None else seed
        scenario = GroupScenario(setup, seed, frames, dec_latency=self.dec_latency, max_offset=max_offset,
                                 max_skew=max_skew, shuffle=shuffle, decoder_gaps=self.decoder_gaps,
                                 idle_traffic=False)
        scenario.phy_stalls = [0] * scenario.cfg.nphy
        if lane_lag is not None:
            exact_lane_lag(scenario, lane_lag, scenario.rng)
        if phy_stalls is not None:
            phy_skew(scenario, phy_stalls)
        run = GroupRun(setup=setup, scenario=scenario, plans=scenario.plans, silent=silent)
        self.runs.append(run)
        return run

    def line_cycles_for(self, setups):
        """Line length that lets every one of these groups reach its compared frames."""
        return max((self.frames_bringup + self.frames_compared) * period_cycles(setup.m) for setup in setups) + 2000

    def crafted_group(self, setup, plans):
        """A group driven from hand-made lane plans, with nothing predicted."""
        run = GroupRun(setup=setup, plans=list(plans), silent=True)
        self.runs.append(run)
        return run

    def describe(self, run):
        if run.scenario is None:
            lanes = {plan.physical: plan.lane for plan in run.plans}
            return f"{run.name} {run.setup}: crafted lanes {lanes}"
        scenario = run.scenario
        return (f"{run.name} {run.setup}: seed {scenario.seed}, lane map {scenario.lane_map()}, "
                f"lane lag {scenario.lane_lags}, PHY stalls {scenario.phy_stalls}, {scenario.tx.frames} frames")

    # LINE AND DECODER
    def start_line(self, runs=None):
        """Drive every run's lanes and PRBS elsewhere, and answer the decoder port from one model."""
        runs = self.runs if runs is None else runs
        plans = [plan for run in runs for plan in run.plans]
        self.line = MultiLine(plans, seed=self.seed)
        self.multi_decoder = MultiDecoder(self.dec_latency, self.rng.getrandbits(32), self.decoder_gaps)
        for run in runs:
            run.line_start = 0
            if run.scenario is not None:
                self.multi_decoder.own(run.scenario)
            if run.silent:
                self.multi_decoder.watch(range(4 * run.setup.base, 4 * run.setup.base + len(run.plans)))
        self.env.decoder.start(self.multi_decoder)
        self.env.lanes.start(self.line)

    def replace_group(self, old, new, margin=1024):
        """Hand the lanes of old (or of the new group's slices) to new from a line cycle margin ahead.

        Returns the line cycle at which the new lanes start. Lanes of old
        that new does not use get PRBS.
        """
        lanes = set(old.physical_lanes if old is not None else []) | set(new.physical_lanes)
        at = self.line.schedule(margin)
        self.line.replace(new.plans, lanes, at)
        new.line_start = at
        if old is not None and old.scenario is not None:
            self.multi_decoder.release(old.scenario)
        if new.scenario is not None:
            self.multi_decoder.own(new.scenario)
        return at

    def line_cycle_now(self):
        """Line cycle the lanes present now."""
        return self.env.cycle() - self.env.lanes.start_cycle

    # SCOREBOARD
    def input_cycle(self, run):
        """Input cycle of a block position: its time on the latest member, since members leave in step.

        For one PHY this is the latency of the specification. Between PHYs
        it leaves out the wait for the last PHY, which is skew, not latency.
        """
        members = sorted(run.scenario.members)
        cache = {}

        def cycle(member, position):
            start = self.env.lanes.start_cycle
            if start is None:
                return None
            if position not in cache:
                if len(cache) > 64:
                    cache.clear()
                cache[position] = max(block_cycle(run.scenario, other, position) for other in members)
            return start + run.line_start + cache[position]
        return cycle

    def attach(self, run, frames=None):
        """Check the run's member ports block for block against the model."""
        scenario = run.scenario
        frames = self.frames_compared if frames is None else frames
        run.check = self.env.scoreboard.add_group(
            run.name, scenario.ports, scenario.expected(), target_blocks=frames * scenario.blocks_per_frame,
            input_cycle=self.input_cycle(run), dec_latency=self.dec_latency, silent=run.silent)
        self.env.watchdog.reports.append(lambda: self.env.scoreboard.summary(run.check))
        return run.check

    def detach(self, run):
        self.env.scoreboard.remove_group(run.check)

    # REGISTERS
    async def enable(self, run, expect_refused=False):
        setup = run.setup
        value = grp_cfg(1, setup.kind, setup.nphy, setup.base, setup.m, setup.gid)
        transfer = await self.env.apb.transfer(address_of("GRP_CFG", setup.index), value)
        if expect_refused:
            self.check(transfer.slverr, f"enabling {run.name} with 0x{value:08x} was accepted")
            return None
        self.check(not transfer.slverr, f"enabling {run.name} with 0x{value:08x} was refused")
        readback = await self.env.apb.read_checked("GRP_CFG", setup.index)
        self.check(readback == value, f"GRP_CFG[{setup.index}] reads 0x{readback:08x} after writing 0x{value:08x}")
        run.config = value
        run.enabled_cycle = transfer.end_cycle
        return value

    def lock_bound(self, run):
        return math.ceil(self.lock_periods * run.scenario.period_cycles)

    def lock_reference(self, run):
        """Cycle in which the last lane of the run turned valid with its own traffic, or the enable."""
        env = self.env
        start = env.lanes.start_cycle + run.line_start + max(leading_stall(plan) for plan in run.plans)
        first_valid = env.lanes.last_lane_valid_cycle(run.physical_lanes)
        candidates = [start, run.enabled_cycle or 0]
        if first_valid is not None:
            candidates.append(first_valid)
        return max(candidates)

    async def measure_locks(self, runs, limit=None):
        """Poll GRP_STATUS of each run until all its lanes are locked and check the lock time.

        Lock happened after the last poll that saw a lane unlocked, so the
        check fails only when that poll is past the bound already. Both ends
        of the window are logged.
        """
        env = self.env
        pending = list(runs)
        limit = limit or max(self.lock_bound(run) + max(leading_stall(p) for p in run.plans) + 400
                             for run in runs)
        start = env.cycle()
        last_poll = {run.index: start for run in runs}
        while pending and env.cycle() - start <= limit:
            for run in list(pending):
                transfer = await env.apb.transfer(address_of("GRP_STATUS", run.index))
                self.check(not transfer.slverr, f"read of GRP_STATUS[{run.index}] completed with pslverr")
                if GroupStatus.decode(transfer.rdata).all_locked:
                    reference = self.lock_reference(run)
                    run.lock_reference = reference
                    run.lock_window = (last_poll[run.index] - reference, transfer.end_cycle - reference)
                    pending.remove(run)
                last_poll[run.index] = transfer.end_cycle
        for run in runs:
            if not self.check(run.lock_window is not None, f"{run.name}: lanes not all locked within {limit} cycles"):
                continue
            bound = self.lock_bound(run)
            earliest, seen = run.lock_window
            self.logger.info(
                f"{run.name}: lanes locked {max(earliest, 0)} to {seen} cycles after the last lane turned valid "
                f"(bound {bound}, marker period {run.scenario.period_cycles:.1f} cycles)")
            self.check(earliest <= bound, f"{run.name}: lock took more than {earliest} cycles, bound {bound}")
            unlocked = []
            for lane in run.physical_lanes:
                if not LaneStatus.decode(await env.apb.read_checked("LANE_STATUS", lane)).locked:
                    unlocked.append(lane)
            self.check(not unlocked, f"{run.name}: GRP_STATUS reports all lanes locked, lanes {unlocked} are not")

    async def wait_groups(self, runs, bound):
        env = self.env
        start = env.cycle()
        finished = True
        for run in runs:
            left = max(bound - (env.cycle() - start), 1)
            if not await env.scoreboard.wait_group(run.check, env.dut.clk_i, left):
                self.checks(f"blocks not all compared: {env.scoreboard.summary(run.check)}")
                finished = False
        return finished

    async def check_groups(self, runs):
        """Check the status and counters of running groups, all before any of them is disabled."""
        for run in runs:
            self.logger.info(self.env.scoreboard.summary(run.check))
            await self.check_running(run.scenario)
        for run in runs:
            await self.check_clean_counters(run.scenario)

    async def disable_groups(self, runs):
        """Disable the runs back to back, wait for the drain and check how their ports stopped."""
        env = self.env
        disabled = {}
        for run in runs:
            transfer = await env.apb.transfer(address_of("GRP_CFG", run.index), run.config & ~1)
            self.check(not transfer.slverr, f"disabling {run.name} was refused")
            disabled[run.index] = transfer.end_cycle
        draining = await env.apb.read_checked("DRAINING")
        for run in runs:
            self.check(draining >> run.index & 1, f"DRAINING reads 0x{draining:02x} just after {run.name} was disabled")
        drained = await env.wait_drained(limit=DRAIN_CYCLES + 64 + 8 * len(runs))
        self.logger.info(f"groups drained {drained} cycles after the first poll")
        for run in runs:
            ports = run.scenario.ports if run.scenario is not None else list(run.setup_ports())
            if run.check is not None:
                env.scoreboard.remove_group(run.check)
            last = [env.blocks.last_valid_cycle[port] for port in ports]
            if run.silent and all(cycle is None for cycle in last):
                continue
            self.check(len(set(last)) == 1, f"{run.name}: member ports stopped in different cycles {last}")
            self.check(all(cycle is not None and cycle < disabled[run.index] + DRAIN_CYCLES for cycle in last),
                       f"{run.name}: member ports kept sending until cycles {last}, "
                       f"disabled at {disabled[run.index]}")
            for port in ports:
                blocks = await env.apb.read_checked("PORT_BLK_CNT", port)
                errors = await env.apb.read_checked("PORT_ERR_BLK_CNT", port)
                self.check(blocks == env.blocks.blocks[port],
                           f"PORT_BLK_CNT[{port}] reads {blocks}, {env.blocks.blocks[port]} blocks left the port")
                self.check(errors == env.blocks.err_blocks[port],
                           f"PORT_ERR_BLK_CNT[{port}] reads {errors}, {env.blocks.err_blocks[port]} left with err")

    async def trace_groups(self, runs, interval=128):
        """Log every change of the runs' group status, to show where a bring-up stalls."""
        env = self.env
        last = {}
        while self.tracing:
            for run in runs:
                status = await env.group_status(run.index)
                self.history.setdefault(run.index, []).append((env.cycle(), status))
                if last.get(run.index) != status:
                    self.logger.info(f"cycle {env.cycle()}: {run.name} {status.state} locked {int(status.all_locked)} "
                                     f"map {int(status.map_committed)} error {int(status.map_error)} "
                                     f"armed 0x{status.phys_armed:02x} released 0x{status.phys_released:02x}")
                    last[run.index] = status
            await ClockCycles(env.dut.clk_i, interval)

    def start_tracing(self, runs):
        self.tracing = True
        return cocotb.start_soon(self.trace_groups(runs))

    async def stop_tracing(self, tracer):
        # The tracer finishes its APB transfer before it stops, so no
        # completion is left over for the next access.
        self.tracing = False
        if tracer is not None:
            await tracer

    def cycle_bound(self, runs):
        longest = max(line_cycles(run.scenario) for run in runs if run.scenario is not None)
        return longest + 4 * DRAIN_CYCLES + 400 * len(runs) + 4000

    # WHOLE FLOW
    async def bring_up(self, runs, trace=False):
        """Reset, enable every run after the post-reset drain, start the line and measure the locks."""
        env = self.env
        for run in runs:
            self.logger.info(self.describe(run))
        bound = self.cycle_bound(runs)
        env.watchdog.arm(bound)
        await self.setup_dut()
        for run in runs:
            if run.scenario is not None:
                self.attach(run)
        for run in runs:
            await self.enable(run)
        self.start_line(runs)
        self.tracer = self.start_tracing(runs) if trace else None
        await self.measure_locks([run for run in runs if run.scenario is not None])
        return bound

    async def run_to_end(self, runs, bound):
        """Wait for every predicted, non-silent run to be compared, check them all, then disable them."""
        checked = [run for run in runs if run.scenario is not None and not run.silent]
        finished = await self.wait_groups(checked, bound)
        if self.tracer is not None:
            await self.stop_tracing(self.tracer)
        if not finished:
            return False
        await self.check_groups(checked)
        await self.disable_groups(runs)
        self.env.watchdog.disarm()
        return True
